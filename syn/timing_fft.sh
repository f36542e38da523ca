#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 kfs_fft|kfs_twiddle [LOG2_POINTS], $0 kfs_fft_delay [DEPTH] or $0 kfs_fft_cmul" >&2
  exit 2
fi

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"

export TMPDIR=/tmp
flow_home="${FLOW_HOME:-/opt/orfs/flow}"
lib_source="$flow_home/platforms/asap7/lib/NLDM"

# The delay line of one lane stage and one complex multiplier can be timed
# alone, which is much faster than the whole FFT.
unit="$1"
case "$unit" in
  kfs_fft | kfs_twiddle)
    size="${2:-10}"
    param="LOG2_POINTS=$size"
    ;;
  kfs_fft_delay)
    size="${2:-8192}"
    param="DEPTH=$size"
    ;;
  kfs_fft_cmul)
    param="FIXED_TWIDDLE=0"
    ;;
  *)
    echo "unknown unit $unit" >&2
    exit 2
    ;;
esac

lib_dir="$root/build/timing/fft_lib"
mkdir -p "$lib_dir"

# SLOW CORNER LIBERTY
# dfflibmap and abc take plain files, so the packed RVT SS files are unpacked once.
libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120; do
  name="asap7sc7p5t_${group}.lib"
  if [ ! -f "$lib_dir/$name" ]; then
    if [ -f "$lib_source/$name.gz" ]; then
      gunzip -c "$lib_source/$name.gz" > "$lib_dir/$name"
    else
      cp "$lib_source/$name" "$lib_dir/$name"
    fi
  fi
  libs+=("$lib_dir/$name")
done

# SOURCES
# By default the RAM wrappers stay flop arrays, which only finishes at small
# sizes. KFS_TIMING_RAMS=macros maps them to the stand-in macros with their
# own Liberty timing, as the layout flow does.
rams="${KFS_TIMING_RAMS:-flops}"
files=(rtl/common/kfs_pkg.sv)
defines=()
macro_libs=()
if [ "$rams" = macros ]; then
  files+=(rtl/common/kfs_macro_pkg.sv rtl/common/kfs_ram_sp_macro.sv)
  defines+=(KFS_ASAP7_MACROS)
  for macro in fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 \
    fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28; do
    macro_libs+=("$lib_source/$macro.lib")
  done
fi
files+=(rtl/common/kfs_ram_sp.sv)

work="$root/build/timing/$unit/${param}_$rams"
rm -rf "$work"
mkdir -p "$work"
while read -r line; do
  case "$line" in
    rtl/fft/*) files+=("$line") ;;
  esac
done < rtl/kfs.f

export KFS_TIMING_UNIT="$unit"
export KFS_TIMING_WORK="$work"
export KFS_TIMING_LIBS="${libs[*]}"
export KFS_TIMING_DFF_LIB="$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
export KFS_TIMING_PARAMS="$param"
export KFS_TIMING_FILES="${files[*]}"
export KFS_TIMING_DEFINES="${defines[*]}"
export KFS_TIMING_MACRO_LIBS="${macro_libs[*]}"
export KFS_TIMING_SDC="$root/syn/timing_fft.sdc"

# SYNTHESIS AND TIMING
start=$(date +%s)
nice -n 10 yosys -q -l "$work/yosys.log" -c "$root/syn/timing_fft_synth.tcl" > /dev/null
nice -n 10 sta -no_init -exit "$root/syn/timing_fft_sta.tcl" > "$work/sta.log" 2>&1
end=$(date +%s)

slack=$(awk '/worst slack/ {print $NF}' "$work/worst_slack.txt")
cells=$(awk '/cells$/ {print $1; exit}' "$work/stat.txt")
echo "$unit $param rams=$rams cells=${cells:-?} worst_slack_ps=$slack seconds=$((end - start))" \
  | tee "$work/summary.txt"
