#!/usr/bin/env bash
# Run every test of dv/tests/suite.txt and report against the known-issues list.
set -uo pipefail
cd "$(dirname "$0")/.."

suite=${SUITE:-dv/tests/suite.txt}
known=dv/tests/known_failures.txt
mkdir -p build/logs
failed=()
known_failed=()
passed=()

is_known() {
  grep -q "^$1[[:space:]]" "${known}" 2>/dev/null
}

while read -r name timeout_s command; do
  [[ -z "${name}" || "${name}" == \#* ]] && continue
  log=build/logs/${name}.log
  start=$(date +%s)
  timeout "${timeout_s}" bash -c "${command}" >"${log}" 2>&1
  rc=$?
  elapsed=$(($(date +%s) - start))
  if [[ ${rc} -eq 0 ]]; then
    passed+=("${name}")
    echo "PASS ${name} (${elapsed} s)"
  elif is_known "${name}"; then
    known_failed+=("${name}")
    echo "KNOWN ${name} (exit ${rc}, ${elapsed} s): $(grep "^${name}[[:space:]]" "${known}" | cut -f2-)"
  else
    failed+=("${name}")
    echo "FAIL ${name} (exit ${rc}, ${elapsed} s), last lines of ${log}:"
    tail -n 20 "${log}" | sed 's/^/    /'
  fi
done <"${suite}"

echo "tests: ${#passed[@]} passed, ${#known_failed[@]} known issues, ${#failed[@]} failed"
[[ ${#failed[@]} -eq 0 ]]
