#!/usr/bin/env bash
# Full-size run: build at LOG2_POINTS 17, play the full-size scenarios, then measure the targets.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export KFS_TB_LOG2=17
build_dir=${KFS_TB_BUILD:-build/top}
failed=0
passed=0
if ! dv/tb/build.sh 17 rtl; then
  echo "FAIL: testbench did not build at LOG2_POINTS 17"
  echo "full-size: 0 passed, 4 failed"
  exit 1
fi
for name in full_size search_reference; do
  if KFS_TB_TIMEOUT=${KFS_TB_TIMEOUT:-7200} dv/tb/run_case.sh "$name"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

# The model side of the reference search case is checked on the files that
# run_case.sh generated, which saves a second run of the chain model (about
# 8 minutes at this length).
case_dir=$build_dir/search_reference
if PYTHONPATH=dv/model python3 dv/tests/cases/search_reference.py "$case_dir"; then
  echo "PASS: search_reference on the model"
  passed=$((passed + 1))
else
  echo "FAIL: search_reference on the model"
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
