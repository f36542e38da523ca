#!/usr/bin/env bash
# Yosys reads the whole design and fails on latches, loops, undriven or multiply driven nets.
set -euo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
mkdir -p build/elab
status=0
for log2_points in ${ELAB_SIZES:-10 17}; do
  log=build/elab/elab_${log2_points}.log
  echo "elab: yosys LOG2_POINTS=${log2_points}"
  if ! yosys -q -l "${log}" -p "
      read_slang -f rtl/kfs.f --top kfs_top -G LOG2_POINTS=${log2_points}
      hierarchy -check -top kfs_top
      proc
      flatten
      opt_clean
      check -assert
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    "; then
    echo "elab: FAIL at LOG2_POINTS=${log2_points}, see ${log}"
    status=1
  fi
done
exit "${status}"
