#!/usr/bin/env bash
set -euo pipefail
root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="$root/build/twiddle"
mkdir -p "$build"
status=0
for log2_points in 10 11 12 13 14 15 16 17; do
  out="$build/l$log2_points"
  verilator --binary --timing --assert -Wall -Wno-fatal -j 2 --x-initial unique ${COVERAGE_DIR:+--coverage-line --coverage-user} \
    -GLOG2_POINTS="$log2_points" --top-module tb_twiddle --Mdir "$out" -o tb \
    "${KFS_PKG:-$root/rtl/common/kfs_pkg.sv}" "$root/rtl/fft/kfs_twiddle_table.sv" \
    "$root/rtl/fft/kfs_twiddle.sv" "$root/dv/unit/twiddle/tb_twiddle.sv" \
    > "$out.build.log" 2>&1 || { echo "FAIL build LOG2_POINTS=$log2_points (see $out.build.log)"; status=1; continue; }
  python3 "$root/dv/unit/twiddle/twiddle_expected.py" "$log2_points" "$out/expected.hex" || status=1
  "$out/tb" +verilator+rand+reset+2 ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/twiddle_$log2_points.dat} +expected="$out/expected.hex" > "$out.log" 2>&1 || status=1
  grep -E "PASS|FAIL|ERROR" "$out.log" | head -5
  grep -q PASS "$out.log" || status=1
done
if [ "$status" -ne 0 ]; then
  echo "FAIL twiddle"
  exit 1
fi
echo "PASS twiddle"
