#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 <unit, e.g. kfs_sk>" >&2
  exit 2
fi

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"

export TMPDIR=/tmp
flow_home="${FLOW_HOME:-/opt/orfs/flow}"
lib_dir="$flow_home/platforms/asap7/lib/NLDM"

unit="$1"
unit_file=$(grep -m1 "/${unit}\.sv$" rtl/kfs.f || true)
if [ -z "$unit_file" ]; then
  echo "$unit is not in rtl/kfs.f" >&2
  exit 2
fi
unit_dir=$(dirname "$unit_file")
log2_points="${KFS_LOG2_POINTS:-17}"
rams="${KFS_TIMING_RAMS:-macros}"
work="$root/build/timing/$unit"
if [ "$log2_points" != 17 ] || [ "$rams" != macros ]; then
  work="${work}_l${log2_points}_${rams}"
fi
sta_only="${KFS_TIMING_STA_ONLY:-0}"
if [ "$sta_only" != 1 ]; then
  rm -rf "$work"
fi
mkdir -p "$work" "$root/build/timing/lib"

# SLOW CORNER LIBERTY
# The RVT SS files, unpacked once because dfflibmap takes one plain file.
libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120; do
  name="asap7sc7p5t_${group}.lib"
  target="$root/build/timing/lib/$name"
  if [ ! -f "$target" ]; then
    if [ -f "$lib_dir/$name.gz" ]; then
      gunzip -c "$lib_dir/$name.gz" > "$target"
    else
      cp "$lib_dir/$name" "$target"
    fi
  fi
  libs+=("$target")
done
dff_lib="$root/build/timing/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"

# RAM MODELS
# With macros the RAM wrappers map to the stand-in macros and their own
# Liberty timing, as in the layout flow. With flops they stay flop arrays,
# which only finishes at small sizes.
files=(rtl/common/kfs_pkg.sv rtl/common/kfs_macro_pkg.sv)
macro_libs=()
defines=()
if [ "$rams" = macros ]; then
  files+=(rtl/common/kfs_ram_sp_macro.sv rtl/common/kfs_ram_rf_macro.sv)
  defines+=(KFS_ASAP7_MACROS)
  for macro in fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 \
    fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
    fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
    macro_libs+=("$lib_dir/$macro.lib")
  done
fi
files+=(rtl/common/kfs_ram_sp.sv rtl/common/kfs_ram_1r1w.sv rtl/common/kfs_ram_read_mux.sv
  rtl/common/kfs_rst_sync.sv)
while read -r line; do
  case "$line" in
    "$unit_dir"/*) files+=("$line") ;;
  esac
done < rtl/kfs.f

params=""
if grep -Eq "parameter[^;]*\bLOG2_POINTS\b" "$unit_file"; then
  params="LOG2_POINTS=$log2_points"
fi

export KFS_TIMING_UNIT="$unit"
export KFS_TIMING_WORK="$work"
export KFS_TIMING_LIBS="${libs[*]}"
export KFS_TIMING_DFF_LIB="$dff_lib"
export KFS_TIMING_MACRO_LIBS="${macro_libs[*]}"
export KFS_TIMING_DEFINES="${defines[*]}"
export KFS_TIMING_PARAMS="$params"
export KFS_TIMING_FILES="${files[*]}"
export KFS_TIMING_SDC="$root/syn/timing_unit.sdc"
export KFS_TIMING_PLATFORM="$flow_home/platforms/asap7"

# SYNTHESIS AND TIMING
start=$(date +%s)
if [ "$sta_only" != 1 ]; then
  nice -n 10 yosys -q -l "$work/yosys.log" -c "$root/syn/timing_unit_synth.tcl" > /dev/null
fi
nice -n 10 openroad -no_init -exit "$root/syn/timing_unit_sta.tcl" > "$work/sta.log" 2>&1
end=$(date +%s)

slack=$(awk '/worst slack/ {print $NF}' "$work/worst_slack.txt")
cells=$(awk '/cells$/ {print $1; exit}' "$work/stat.txt")
echo "$unit LOG2_POINTS=$log2_points rams=$rams cells=${cells:-?} worst_slack_ps=$slack seconds=$((end - start))" \
  | tee "$work/summary.txt"
