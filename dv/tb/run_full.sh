#!/usr/bin/env bash
# Full-size run: build at LOG2_POINTS 17, play the full-size scenario, then measure the targets.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export KFS_TB_LOG2=17
failed=0
passed=0
if ! dv/tb/build.sh 17 rtl; then
  echo "FAIL: testbench did not build at LOG2_POINTS 17"
  echo "full-size: 0 passed, 2 failed"
  exit 1
fi
if KFS_TB_TIMEOUT=${KFS_TB_TIMEOUT:-7200} dv/tb/run_case.sh full_size; then
  passed=$((passed + 1))
else
  failed=$((failed + 1))
fi
if python3 dv/tb/targets_rtl.py --log2-points 17; then
  echo "PASS: targets on the RTL"
  passed=$((passed + 1))
else
  echo "FAIL: targets on the RTL"
  failed=$((failed + 1))
fi
echo "full-size: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
