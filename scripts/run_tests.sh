#!/usr/bin/env bash
# Run every test of dv/tests/suite.txt in parallel and report against the known-issues list.
set -uo pipefail
cd "$(dirname "$0")/.."

suite=${SUITE:-dv/tests/suite.txt}
known=dv/tests/known_failures.txt
jobs=${TEST_JOBS:-$(( $(nproc) > 8 ? 4 : ($(nproc) + 1) / 2 ))}
only=${TESTS:-}
mkdir -p build/logs build/results
rm -f build/results/*

run_one() {
  local name=$1 timeout_s=$2
  shift 2
  local start rc
  start=$(date +%s)
  timeout "${timeout_s}" bash -c "$*" >"build/logs/${name}.log" 2>&1
  rc=$?
  echo "${rc} $(($(date +%s) - start))" >"build/results/${name}"
}
export -f run_one

# SUITE
names=()
timeouts=()
commands=()
while read -r name timeout_s command; do
  [[ -z "${name}" || "${name}" == \#* ]] && continue
  [[ -n "${only}" && " ${only} " != *" ${name} "* ]] && continue
  names+=("${name}")
  timeouts+=("${timeout_s}")
  commands+=("${command}")
done <"${suite}"
if [[ ${#names[@]} -eq 0 ]]; then
  echo "FAIL: no test selected from ${suite}"
  exit 1
fi

for index in "${!names[@]}"; do
  printf '%s\0%s\0%s\0' "${names[index]}" "${timeouts[index]}" "${commands[index]}"
done | xargs -0 -n 3 -P "${jobs}" bash -c 'run_one "$0" "$1" "$2"'

passed=0
known_failed=0
failed=0
for name in "${names[@]}"; do
  if [[ ! -f build/results/${name} ]]; then
    echo "FAIL ${name}: no result"
    failed=$((failed + 1))
    continue
  fi
  read -r rc elapsed <"build/results/${name}"
  if [[ ${rc} -eq 0 ]]; then
    passed=$((passed + 1))
    echo "PASS ${name} (${elapsed} s)"
  elif grep -q "^${name}[[:space:]]" "${known}" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "KNOWN ${name} (exit ${rc}, ${elapsed} s): $(grep "^${name}[[:space:]]" "${known}" | cut -f2-)"
  else
    failed=$((failed + 1))
    [[ ${rc} -eq 124 ]] && echo "FAIL ${name}: time-out after ${elapsed} s"
    echo "FAIL ${name} (exit ${rc}, ${elapsed} s), last lines of build/logs/${name}.log:"
    tail -n 20 "build/logs/${name}.log" | sed 's/^/    /'
  fi
done

echo "tests: ${passed} passed, ${known_failed} known issues, ${failed} failed"
[[ ${failed} -eq 0 ]]
