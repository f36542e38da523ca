#!/bin/sh
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD="$ROOT/build/ctrl"
mkdir -p "$BUILD"
cd "$BUILD"

verilator --binary --timing --assert -Wall -j 2 ${COVERAGE_DIR:+--coverage-line --coverage-user -Wno-UNOPTFLAT} \
  --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --top-module tb_kfs_ctrl -Mdir obj_tb \
  "$ROOT/dv/unit/ctrl/waivers.vlt" \
  "$ROOT/rtl/common/kfs_pkg.sv" \
  "$ROOT/rtl/common/kfs_rst_sync.sv" \
  "$ROOT/rtl/ctrl/kfs_ctrl_pps.sv" \
  "$ROOT/rtl/ctrl/kfs_ctrl_stats.sv" \
  "$ROOT/rtl/ctrl/kfs_ctrl_table.sv" \
  "$ROOT/rtl/ctrl/kfs_ctrl_run.sv" \
  "$ROOT/rtl/ctrl/kfs_ctrl.sv" \
  "$ROOT/rtl/ctrl/kfs_ctrl_checker.sv" \
  "$ROOT/dv/unit/ctrl/tb_kfs_ctrl.sv" > build.log 2>&1 || { cat build.log; exit 1; }

status=0
for seed in 1 7 42; do
  ./obj_tb/Vtb_kfs_ctrl +verilator+rand+reset+2 +verilator+seed+$seed ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/ctrl_$seed.dat} > "run_$seed.log" 2>&1 || status=1
  grep -E "^(PASS|FAIL)" "run_$seed.log" || echo "FAIL seed $seed: no verdict"
  grep -q "^PASS" "run_$seed.log" || status=1
done
python3 "$ROOT/dv/unit/ctrl/check_header.py" || status=1
exit $status
