#!/usr/bin/env bash
set -uo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
status=0
for log2_points in 10 11 12; do
  "$here/run_one.sh" "$log2_points" || status=1
done
for log2_points in 10 11 12 13 14 15 16 17; do
  python3 "$here/schedule_check.py" "$log2_points" || status=1
done
if [ "$status" -ne 0 ]; then
  echo "FAIL fft unit"
  exit 1
fi
echo "PASS fft unit"
