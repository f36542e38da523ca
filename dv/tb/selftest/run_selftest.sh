#!/usr/bin/env bash
# Testbench self-test against the stand-in kfs_top: good runs pass, every injected fault fails.
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
out=build/top/selftest
mkdir -p "$out"
dv/tb/build.sh 10 selftest || { echo "selftest: 0 passed, 1 failed"; exit 1; }
binary=build/top/obj_selftest_10/Vkfs_tb_top
passed=0
failed=0

# expect <PASS|FAIL> <name> <variant> [plusargs]
expect() {
  local want=$1 name=$2 variant=$3
  shift 3
  python3 dv/tb/selftest/gen_selftest.py "$out/$variant" "$variant" || { failed=$((failed + 1)); return; }
  timeout 300 "$binary" +case_dir="$out/$variant" +verilator+rand+reset+2 +verilator+seed+5 "$@" \
    > "$out/$name.log" 2>&1
  local status=$?
  local seen=FAIL
  [ $status -eq 0 ] && grep -q '^PASS' "$out/$name.log" && seen=PASS
  if [ "$seen" = "$want" ]; then
    echo "PASS: selftest $name (testbench said $seen)"
    passed=$((passed + 1))
  else
    grep -E '^ERROR' "$out/$name.log" | head -5
    echo "FAIL: selftest $name (testbench said $seen, expected $want, log in $out/$name.log)"
    failed=$((failed + 1))
  fi
}

expect PASS plain plain
expect PASS reset reset
expect PASS hold hold
expect PASS reset_probe plain +test=reset_probe +probe_cycle=9000
expect FAIL corrupt_payload plain +dummy_fault=corrupt
expect FAIL cross_4k plain +dummy_fault=cross4k
expect FAIL apb_hang plain +dummy_fault=hang
expect FAIL skipped_record plain +dummy_fault=skip
expect FAIL bad_read bad_read
expect FAIL pready_in_reset plain +test=reset_probe +probe_cycle=9000 +dummy_fault=early_ready
expect FAIL ready_low_everything plain +dummy_fault=hang +watchdog=3000
expect FAIL diode_pulse plain +dummy_fault=diode
expect FAIL irq_pulse plain +dummy_fault=irq
expect FAIL ring_request_late plain +dummy_fault=ring_irq_late

echo "selftest: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
