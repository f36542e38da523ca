#!/usr/bin/env bash
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"

all_units="kfs_fft kfs_separate kfs_pfb kfs_sk kfs_integrator kfs_filterbank kfs_dedisp kfs_dma kfs_stokes kfs_ingress kfs_twiddle kfs_ctrl"
units="${*:-$all_units}"
jobs="${KFS_TIMING_JOBS:-2}"

# Largest units first, two at a time
mkdir -p build/timing
printf '%s\n' $units | xargs -P "$jobs" -I{} sh -c \
  'syn/timing_unit.sh "$1" > "build/timing/$1.log" 2>&1 || echo "$1: timing run failed, see build/timing/$1.log"' _ {}

# SUMMARY
# A unit without a parsed slack, or with negative slack, fails the target.
field() {
  sed -n "s/.*$1 \([-0-9.]*\)\$/\1/p" "$2" 2>/dev/null
}

status=0
report=build/timing/report.txt
printf '%-16s %10s %10s %10s %10s\n' unit cells slack_ps input_ps output_ps > "$report"
for unit in $units; do
  work="build/timing/$unit"
  cells=$(sed -n 's/.* cells=\([^ ]*\) .*/\1/p' "$work/summary.txt" 2>/dev/null)
  slack=$(field "worst slack max" "$work/worst_slack.txt")
  input=$(field "worst input slack" "$work/port_slack.txt")
  output=$(field "worst output slack" "$work/port_slack.txt")
  if [ -z "$slack" ]; then
    slack="none"
    status=1
  elif awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    status=1
  fi
  printf '%-16s %10s %10s %10s %10s\n' "$unit" "${cells:-?}" "$slack" "${input:-?}" "${output:-?}" >> "$report"
done
cat "$report"

# PATHS BETWEEN UNITS
# Every link of kfs_top is checked from the port slacks of both sides, so a
# unit left out of this run counts with its last figures in build/timing.
if ! python3 syn/timing_links.py; then
  status=1
fi
exit "$status"
