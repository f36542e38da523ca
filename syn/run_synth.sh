#!/usr/bin/env bash
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"

export TMPDIR=/tmp
export FLOW_HOME="${FLOW_HOME:-/opt/orfs/flow}"

all_units="kfs_fft kfs_separate kfs_integrator kfs_pfb kfs_filterbank kfs_sk kfs_stokes kfs_dma kfs_ingress kfs_ctrl kfs_dedisp"
log2_points="${KFS_LOG2_POINTS:-17}"
jobs="${KFS_SYNTH_JOBS:-2}"
time_limit="${KFS_SYNTH_TIMEOUT:-3600}"

common_files=(
  rtl/common/kfs_pkg.sv
  rtl/common/kfs_macro_pkg.sv
  rtl/common/kfs_ram_sp_macro.sv
  rtl/common/kfs_ram_rf_macro.sv
  rtl/common/kfs_ram_sp.sv
  rtl/common/kfs_ram_1r1w.sv
  rtl/common/kfs_ram_read_mux.sv
  rtl/common/kfs_rst_sync.sv
)

# FLOW CALL
# Arguments are the unit, its top parameters, its files and then the flow
# targets, which start at the first argument that is not a .sv file.
flow() {
  local unit="$1"
  local top_params="$2"
  shift 2

  # Modules above the platform's keep size (in NAND2 equivalents) keep their
  # hierarchy through mapping, and identical modules are merged first, so
  # that ABC maps each distinct module once. Flat mapping of kfs_fft did not
  # finish.
  local hierarchy_settings=(
    SYNTH_HIERARCHICAL=1
    SYNTH_MINIMUM_KEEP_SIZE="${KFS_SYNTH_KEEP_SIZE:-1000}"
    SYNTH_CANONICALIZE_TCL="$root/syn/synth_share.tcl"
  )

  local files=()
  while [ "$#" -gt 0 ] && [[ "$1" == *.sv ]]; do
    files+=("$root/$1")
    shift
  done
  KFS_ROOT="$root" KFS_UNIT="$unit" KFS_TOP="$unit" \
    KFS_VERILOG_FILES="${files[*]}" KFS_TOP_PARAMS="$top_params" \
    WORK_HOME="$root/build/synth/$unit" NUM_CORES=1 \
    timeout --kill-after=60 "$time_limit" \
    nice -n 10 make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    "${hierarchy_settings[@]}" "$@"
}

# ONE UNIT
run_unit() {
  local unit="$1"
  local unit_dir="rtl/${unit#kfs_}"
  local work="$root/build/synth/$unit"
  rm -rf "$work"
  mkdir -p "$work"

  # Package first, then the unit's own lines of the shipped file list
  local files=("${common_files[@]}")
  local line
  while read -r line; do
    case "$line" in
      "$unit_dir"/*) files+=("$line") ;;
    esac
  done < rtl/kfs.f
  printf '%s\n' "${files[@]}" > "$work/files.txt"

  # kfs_stokes has no size parameter
  local top_params=""
  local slang_params=()
  if grep -Eq "parameter[^;]*\bLOG2_POINTS\b" "$unit_dir/$unit.sv"; then
    top_params="LOG2_POINTS $log2_points"
    slang_params=(-G "LOG2_POINTS=$log2_points")
  fi

  local start end status
  start=$(date +%s)

  # Elaborated hierarchy for the RAM wrapper parameters
  slang -q -D SYNTHESIS -D KFS_ASAP7_MACROS --ignore-unknown-modules \
    --top "$unit" "${slang_params[@]}" "${files[@]}" \
    --ast-json "$work/hierarchy.json" > "$work/slang.log" 2>&1
  status=$?

  if [ "$status" -eq 0 ] && [ "$elaborate_only" = 1 ]; then
    touch "$work/elaborated_only"
  elif [ "$status" -eq 0 ]; then
    flow "$unit" "$top_params" "${files[@]}" synth > "$work/flow.log" 2>&1
    status=$?
  fi

  end=$(date +%s)
  echo "$status" > "$work/status"
  echo "$((end - start))" > "$work/wall_seconds"
  if [ "$status" -eq 0 ] && [ "$elaborate_only" = 1 ]; then
    echo "$unit: elaborated in $((end - start)) s, not synthesized"
  elif [ "$status" -eq 0 ]; then
    echo "$unit: synthesized in $((end - start)) s"
  else
    echo "$unit: FAILED with status $status after $((end - start)) s (see build/synth/$unit)"
  fi
  return "$status"
}

# The SRAM count needs only the elaborated hierarchy, so --elaborate stops
# after slang. The report still fails for a unit that was not synthesized.
if [ "${1:-}" = "--elaborate" ]; then
  export KFS_SYNTH_ELABORATE_ONLY=1
  shift
fi
elaborate_only="${KFS_SYNTH_ELABORATE_ONLY:-0}"

if [ "${1:-}" = "--one" ]; then
  run_unit "$2"
  exit $?
fi

# ALL UNITS, TWO AT A TIME
units="${*:-$all_units}"
mkdir -p build/synth
printf '%s\n' $units | xargs -P "$jobs" -I{} "$0" --one {}
