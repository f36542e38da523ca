#!/usr/bin/env bash
set -uo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
start=$(date +%s)
status=0
"$here/run_one.sh" 17 --full || status=1
echo "run time $(( $(date +%s) - start )) s"
if [ "$status" -ne 0 ]; then
  echo "FAIL fft unit full size"
  exit 1
fi
echo "PASS fft unit full size"
