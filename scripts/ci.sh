#!/usr/bin/env bash
# Every CI check. The targets run side by side, each into its own log, and the
# logs are printed in a fixed order once the last one has ended.
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/ci
rm -f build/ci/*.status

# make coverage runs the test suite, so the suite runs once. The mutants have
# the most slack, so they run at a lower priority.
targets=(lint elab coverage mutants formal)
for target in "${targets[@]}"; do
  priority=0
  [[ ${target} == mutants ]] && priority=5
  (
    start=$(date +%s)
    nice -n "${priority}" make --no-print-directory "${target}" >"build/ci/${target}.log" 2>&1
    echo "$? $(($(date +%s) - start))" >"build/ci/${target}.status"
  ) &
done
wait

status=0
for target in "${targets[@]}"; do
  echo "== make ${target}"
  cat "build/ci/${target}.log"
  rc=missing
  seconds=unknown
  read -r rc seconds <"build/ci/${target}.status"
  if [[ ${rc} != 0 ]]; then
    echo "== make ${target}: FAIL"
    status=1
  fi
  echo "== make ${target}: ${seconds} s"
done
exit "${status}"
