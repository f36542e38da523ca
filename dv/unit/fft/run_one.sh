#!/usr/bin/env bash
set -euo pipefail
log2_points="$1"
shift
root="$(cd "$(dirname "$0")/../../.." && pwd)"
out="$root/build/fft/l$log2_points"
mkdir -p "$out"
python3 "$root/dv/unit/fft/fft_vectors.py" generate "$log2_points" "$out" "$@"
verilator --binary --timing --assert -Wall -Wno-fatal -j 2 --x-initial unique ${COVERAGE_DIR:+--coverage-line --coverage-user} \
  -GLOG2_POINTS="$log2_points" --top-module tb_fft --Mdir "$out/obj" -o tb \
  "${KFS_PKG:-$root/rtl/common/kfs_pkg.sv}" "$root/rtl/common/kfs_ram_sp.sv" "$root/rtl/common/kfs_ram_read_mux.sv" \
  "$root"/rtl/fft/kfs_twiddle_table.sv "$root"/rtl/fft/kfs_twiddle.sv \
  "$root"/rtl/fft/kfs_fft_butterfly.sv "$root"/rtl/fft/kfs_fft_cmul.sv "$root"/rtl/fft/kfs_fft_delay.sv \
  "$root"/rtl/fft/kfs_fft_sdf_stage.sv "$root"/rtl/fft/kfs_fft_rotator_frame.sv \
  "$root"/rtl/fft/kfs_fft_rotator_index.sv "$root"/rtl/fft/kfs_fft_rotator.sv \
  "$root"/rtl/fft/kfs_fft_lane_index.sv "$root"/rtl/fft/kfs_fft_lane_rotator.sv "$root"/rtl/fft/kfs_fft_cross.sv \
  "$root"/rtl/fft/kfs_fft_frame.sv "$root"/rtl/fft/kfs_fft.sv "$root"/rtl/fft/kfs_fft_checker.sv \
  "$root/dv/unit/fft/tb_fft.sv" > "$out/build.log" 2>&1 \
  || { tail -30 "$out/build.log"; echo "FAIL fft build LOG2_POINTS=$log2_points"; exit 1; }
status=0
"$out/obj/tb" +verilator+rand+reset+2 +stimulus="$out/stimulus.txt" +output="$out/output.txt" ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/fft_$log2_points.dat} \
  > "$out/sim.log" 2>&1 || status=1
grep -E "PASS|FAIL|ERROR|Assertion|%Error" "$out/sim.log" | head -20 || true
grep -q "^PASS" "$out/sim.log" || status=1
python3 "$root/dv/unit/fft/fft_vectors.py" check "$log2_points" "$out" || status=1
exit "$status"
