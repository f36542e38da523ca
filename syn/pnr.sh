#!/usr/bin/env bash
# Layout of one unit or submodule with the stock OpenROAD flow:
# syn/pnr.sh <module> [log2_points] [NAME=VALUE ...]
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"

export TMPDIR=/tmp
export FLOW_HOME="${FLOW_HOME:-/opt/orfs/flow}"

module="$1"
log2_points="${2:-10}"
params=("${@:3}")
suffix=$(printf '_%s' "${params[@]}" | tr -d '=')
work="${KFS_PNR_WORK:-$root/build/pnr/${module}_${log2_points}${params:+$suffix}}"
time_limit="${KFS_PNR_TIMEOUT:-14400}"
target="${KFS_PNR_TARGET:-finish}"

# FILE LIST
# The macro shims are ASAP7 only and stay out of rtl/kfs.f. The common lines
# of rtl/kfs.f come next, then every line of the module's own folder.
module_file=$(grep -l "^module $module\b" $(cat rtl/kfs.f) | head -n 1)
if [ -z "$module_file" ]; then
  echo "$module is not defined in rtl/kfs.f" >&2
  exit 2
fi
files=("$root/rtl/common/kfs_macro_pkg.sv" "$root/rtl/common/kfs_ram_sp_macro.sv"
  "$root/rtl/common/kfs_ram_rf_macro.sv")
while read -r line; do
  case "$line" in
    rtl/common/* | "$(dirname "$module_file")"/*) files+=("$root/$line") ;;
  esac
done < rtl/kfs.f

# Size first, then the piece's own parameters
top_params=""
if grep -Eq "parameter[^;]*\bLOG2_POINTS\b" "$module_file"; then
  top_params="LOG2_POINTS $log2_points"
fi
for param in "${params[@]}"; do
  top_params+=" ${param%%=*} ${param#*=}"
done

export KFS_ROOT="$root" KFS_UNIT="$module" KFS_TOP="$module"
export KFS_VERILOG_FILES="${files[*]}" KFS_TOP_PARAMS="$top_params"
export WORK_HOME="$work" NUM_CORES="${KFS_PNR_CORES:-$(nproc)}"
export DESIGN_CONFIG="$root/syn/config.mk"

# Reports of an earlier run only
if [ "${KFS_PNR_CHECK_ONLY:-0}" = 1 ]; then
  exec python3 "$root/syn/pnr_check.py" "$work" "$module"
fi

# FLOW
rm -rf "$work"
mkdir -p "$work"
start=$(date +%s)
timeout --kill-after=60 "$time_limit" \
  make -f "$FLOW_HOME/Makefile" "$target" > "$work/flow.log" 2>&1
status=$?
echo "$(($(date +%s) - start))" > "$work/wall_seconds"
if [ "$status" -ne 0 ]; then
  echo "$module at LOG2_POINTS=$log2_points ${params[*]}: flow FAILED with status $status (see $work/flow.log)"
  exit 1
fi

# KFS_PNR_TARGET=synth stops after synthesis, for the cell count
if [ "$target" = synth ]; then
  echo "$module at LOG2_POINTS=$log2_points ${params[*]}:" \
    "$(grep -m1 -E '^ +[0-9]+ +[0-9.eE+-]+ +cells$' "$work/reports/asap7/$module/base/synth_stat.txt")"
  exit 0
fi

python3 "$root/syn/pnr_check.py" "$work" "$module"
