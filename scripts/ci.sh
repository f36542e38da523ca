#!/usr/bin/env bash
# Every CI check, with the formal jobs running beside the others.
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build

formal/run.sh >build/formal.log 2>&1 &
formal_pid=$!

status=0
# make coverage runs the test suite, so the suite runs once
for target in lint elab coverage mutants; do
  echo "== make ${target}"
  start=$(date +%s)
  if ! make --no-print-directory "${target}"; then
    echo "== make ${target}: FAIL"
    status=1
  fi
  echo "== make ${target}: $(($(date +%s) - start)) s"
done

echo "== make formal"
if ! wait "${formal_pid}"; then
  echo "== make formal: FAIL"
  status=1
fi
cat build/formal.log
exit "${status}"
