#!/usr/bin/env bash
# Every CI check, with the formal jobs running beside the others.
set -uo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/ci

formal/run.sh >build/ci/formal.log 2>&1 &
formal_pid=$!

# make coverage runs the test suite, so the suite runs once. The mutants come
# after it rather than beside it, because a mutant test that overruns its
# time limit on a loaded machine counts as a survivor.
status=0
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
start=$(date +%s)
if ! wait "${formal_pid}"; then
  echo "== make formal: FAIL"
  status=1
fi
cat build/ci/formal.log
echo "== make formal: ended $(($(date +%s) - start)) s after the other targets"
exit "${status}"
