#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build of the design.
set -euo pipefail
cd "$(dirname "$0")/.."

status=0
for log2_points in ${LINT_SIZES:-10 17}; do
  echo "lint: verilator LOG2_POINTS=${log2_points}"
  if ! verilator --lint-only -Wall -f rtl/kfs.f --top-module kfs_top -GLOG2_POINTS="${log2_points}"; then
    status=1
  fi
  echo "lint: slang LOG2_POINTS=${log2_points}"
  if ! slang -f rtl/kfs.f --top kfs_top -G LOG2_POINTS="${log2_points}" -q; then
    status=1
  fi
done
exit "${status}"
