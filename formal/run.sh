#!/bin/sh
# Runs every SymbiYosys job under formal/ and fails unless every task ends as its job expects.
set -u
ROOT=$(cd "$(dirname "$0")/.." && pwd)
BUILD="$ROOT/build/formal"
export TMPDIR=/tmp
mkdir -p "$BUILD"

# Every job starts at once with its own 60-minute limit, and FORMAL_JOBS caps
# the solver processes of each job. The limit only catches a hung solver,
# because reach1 alone needs about 18 minutes and more on a loaded machine.
jobs=${FORMAL_JOBS:-2}

# LAUNCH
for job in "$ROOT"/formal/*/*.sby; do
  name=$(basename "$job" .sby)
  rm -rf "$BUILD/$name" "$BUILD/$name"_* "$BUILD/$name.rc"

  # sby reads [files] relative to the directory it is started in
  (
    cd "$(dirname "$job")" || exit 1
    timeout 3600 sby -f -j "$jobs" --prefix "$BUILD/$name" "$(basename "$job")" \
      > "$BUILD/$name.log" 2>&1
    echo $? > "$BUILD/$name.rc"
  ) &
done
wait

# VERDICTS
status=0
for job in "$ROOT"/formal/*/*.sby; do
  name=$(basename "$job" .sby)
  rc=$(cat "$BUILD/$name.rc" 2>/dev/null || echo missing)

  # A task passes when sby reports rc=0, which is PASS unless the job sets
  # "expect". A task killed by the timeout has no DONE line.
  tasks=$(awk '/^\[/ { inside = ($0 == "[tasks]"); next } inside && NF { print $1 }' "$job")
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    if [ "$task" = "-" ]; then
      workdir="$BUILD/$name"
    else
      workdir="$BUILD/${name}_$task"
    fi
    done_line=$(grep -F "[$workdir] DONE" "$BUILD/$name.log" | tail -n 1)
    verdict=$(echo "$done_line" | sed -n 's/.*DONE (\([A-Z]*\), rc=\([0-9]*\)).*/\1 \2/p')
    case "$verdict" in
      *" 0") echo "PASS $name $task (${verdict% *})" ;;
      "") echo "FAIL $name $task (no result)"; status=1 ;;
      *) echo "FAIL $name $task (${verdict% *})"; status=1 ;;
    esac
  done

  if [ "$rc" != 0 ]; then
    echo "FAIL $name: sby exit $rc, see $BUILD/$name.log"
    status=1
  fi
done
exit $status
