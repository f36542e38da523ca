#!/usr/bin/env bash
# Generates one scenario and plays it: run_case.sh <case> [extra plusargs]
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
name=$1
shift
# KFS_TB_BUILD is the build folder of dv/tb/build.sh, and KFS_TB_LOG2 forces a
# size instead of the one the scenario sets
build_dir=${KFS_TB_BUILD:-build/top}
label=${KFS_TB_LABEL:-$name}
out=$build_dir/$label

if [ ! -f "dv/tests/cases/$name.py" ]; then
  echo "FAIL: $name: no scenario dv/tests/cases/$name.py"
  exit 1
fi
if [ ! -f dv/model/gen_case.py ]; then
  echo "FAIL: $name: no generator dv/model/gen_case.py"
  exit 1
fi
mkdir -p "$out"
if ! python3 dv/model/gen_case.py "$name" "$out" > "$out/gen.log" 2>&1; then
  tail -5 "$out/gen.log"
  echo "FAIL: $label: generator failed (log in $out/gen.log)"
  exit 1
fi
seed=$(sed -n 's/^seed=//p' "$out/tb.cfg")
log2=${KFS_TB_LOG2:-$(sed -n 's/^log2_points=//p' "$out/tb.cfg")}
binary=$build_dir/obj_rtl_${log2}/Vkfs_tb_top
if [ ! -x "$binary" ]; then
  echo "FAIL: $label: testbench not built ($binary)"
  exit 1
fi

timeout "${KFS_TB_TIMEOUT:-900}" "$binary" +case_dir="$out" +verilator+rand+reset+2 \
  +verilator+seed+"${seed:-1}" ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/top_$label.dat} "$@" > "$out/sim.log" 2>&1
status=$?
if [ $status -ne 0 ] || ! grep -q '^PASS' "$out/sim.log"; then
  grep -E '^(ERROR|NOTE)|%Error|Assertion' "$out/sim.log" | head -20
  echo "FAIL: $label (status $status, log in $out/sim.log)"
  exit 1
fi
grep -E '^ring [01]:' "$out/sim.log" | sed "s/^/  $label: /"
echo "PASS: $label"
