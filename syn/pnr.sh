#!/usr/bin/env bash
# Layout of one unit with the stock OpenROAD flow: syn/pnr.sh <unit> [log2_points]
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"

export TMPDIR=/tmp
export FLOW_HOME="${FLOW_HOME:-/opt/orfs/flow}"

unit="$1"
log2_points="${2:-10}"
work="$root/build/pnr/${unit}_${log2_points}"
time_limit="${KFS_PNR_TIMEOUT:-14400}"


# FILE LIST
files=(
  "$root/rtl/common/kfs_pkg.sv"
  "$root/rtl/common/kfs_macro_pkg.sv"
  "$root/rtl/common/kfs_ram_sp_macro.sv"
  "$root/rtl/common/kfs_ram_rf_macro.sv"
  "$root/rtl/common/kfs_ram_sp.sv"
  "$root/rtl/common/kfs_ram_1r1w.sv"
  "$root/rtl/common/kfs_rst_sync.sv"
)
unit_dir="${KFS_PNR_DIR:-rtl/${unit#kfs_}}"
while read -r line; do
  case "$line" in
    "$unit_dir"/*) files+=("$root/$line") ;;
  esac
done < rtl/kfs.f

top_params=""
if grep -Eq "parameter[^;]*\bLOG2_POINTS\b" "$(grep -l "^module $unit\b" "${files[@]}" | head -n 1)"; then
  top_params="LOG2_POINTS $log2_points"
fi

export KFS_ROOT="$root" KFS_UNIT="$unit" KFS_TOP="$unit"
export KFS_VERILOG_FILES="${files[*]}" KFS_TOP_PARAMS="$top_params"
export WORK_HOME="$work" NUM_CORES="${KFS_PNR_CORES:-$(nproc)}"
export DESIGN_CONFIG="$root/syn/config.mk"

# Reports of an earlier run only
if [ "${KFS_PNR_CHECK_ONLY:-0}" = 1 ]; then
  exec python3 "$root/syn/pnr_check.py" "$work" "$unit"
fi

# FLOW
rm -rf "$work"
mkdir -p "$work"
start=$(date +%s)
timeout --kill-after=60 "$time_limit" \
  make -f "$FLOW_HOME/Makefile" finish > "$work/flow.log" 2>&1
status=$?
echo "$(($(date +%s) - start))" > "$work/wall_seconds"
if [ "$status" -ne 0 ]; then
  echo "$unit at LOG2_POINTS=$log2_points: flow FAILED with status $status (see $work/flow.log)"
  exit 1
fi

python3 "$root/syn/pnr_check.py" "$work" "$unit"
