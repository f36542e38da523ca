#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build of the design, and Verible formatting.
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

# FORMATTING
# The formatter's --verify passes a file it cannot parse, so every file is
# formatted to a scratch copy and compared instead.
scratch=$(mktemp)
trap 'rm -f "${scratch}"' EXIT
checked=0
unformatted=0
while IFS= read -r file; do
  checked=$((checked + 1))
  if ! verible-verilog-format --flagfile=.verible-format-flags "${file}" >"${scratch}"; then
    echo "lint: ${file} cannot be formatted"
    unformatted=$((unformatted + 1))
  elif ! cmp -s "${scratch}" "${file}"; then
    echo "lint: ${file} is not formatted"
    unformatted=$((unformatted + 1))
  fi
done < <(find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \) | sort)
echo "lint: verible-verilog-format, ${checked} files, ${unformatted} not formatted"
if [[ ${checked} -eq 0 || ${unformatted} -ne 0 ]]; then
  status=1
fi
exit "${status}"
