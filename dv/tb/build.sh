#!/usr/bin/env bash
# Builds the top-level testbench once per size: build.sh <log2_points> [rtl|selftest|netlist]
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
log2=${1:-10}
mode=${2:-rtl}
units="ingress pfb fft separate stokes sk integrator filterbank dedisp dma ctrl top"
# KFS_TB_BUILD moves the build folder, so builds of one tree can run side by side
build_dir=${KFS_TB_BUILD:-$root/build/top}
out=$build_dir/obj_${mode}_${log2}
# Netlist mode swaps the modules of KFS_TB_NETLIST_MODULES for KFS_TB_NETLIST_FILES
netlist_modules=""
netlist_units=""
if [ "$mode" = netlist ]; then
  netlist_modules=${KFS_TB_NETLIST_MODULES:?modules to swap}
  out=$build_dir/obj_netlist_${KFS_TB_NETLIST_LABEL:-${netlist_modules// /_}}_${log2}
fi
mkdir -p "$out"
cd "$root"

# A netlist wrapper stops elaboration with $fatal for a parameter set it has
# no netlist for, which Verilator would otherwise only warn about. The
# netlists are hierarchical blocks.
netlist_flags=()
if [ "$mode" = netlist ]; then
  netlist_flags=(-Werror-USERFATAL --hierarchical)
fi

# Design files
design=()
defines=()
if [ "$mode" = selftest ]; then
  design=(rtl/common/kfs_pkg.sv dv/tb/kfs_tb_regs_pkg.sv dv/tb/selftest/kfs_top.sv)
else
  if [ -f rtl/kfs.f ]; then
    while read -r line; do
      line=${line%%#*}
      line=${line%%//*}
      [ -n "${line// /}" ] && design+=("$line")
    done < rtl/kfs.f
    # Sources that the list does not name yet are added, so a new file of a unit still builds
    while read -r file; do
      if ! printf '%s\n' "${design[@]}" | grep -qx "$file"; then
        echo "note: $file is not in rtl/kfs.f, added"
        design+=("$file")
      fi
    done < <(find rtl -mindepth 2 -name '*.sv' ! -name '*_checker.sv' ! -path 'rtl/common/*' | sort)
  else
    design=(rtl/common/kfs_pkg.sv)
    while read -r file; do
      design+=("$file")
    done < <(find rtl -name '*.sv' ! -name '*_checker.sv' ! -path rtl/common/kfs_pkg.sv | sort)
  fi
  design=(rtl/common/kfs_pkg.sv "${design[@]/rtl\/common\/kfs_pkg.sv/}")
  design=($(printf '%s\n' "${design[@]}" | awk 'NF && !seen[$0]++'))
  design=(rtl/common/kfs_pkg.sv dv/tb/kfs_tb_regs_pkg.sv "${design[@]:1}")
  # A unit loses its checker when any of its modules is swapped, because the
  # checkers read names inside their units
  for module in $netlist_modules; do
    file=$(grep -l "^module $module\b" "${design[@]}" | head -n 1)
    [ -n "$file" ] || { echo "FAIL: no module $module to swap"; exit 1; }
    design=($(printf '%s\n' "${design[@]}" | grep -vx "$file"))
    unit=$(basename "$(dirname "$file")")
    [[ " $netlist_units " == *" $unit "* ]] || netlist_units+=" $unit"
  done
  design+=(${KFS_TB_NETLIST_FILES:-})

  # Bound checkers
  # The table answer checker sits in rtl/common, out of the design list, and is
  # added once for the unit checkers that instantiate it.
  shared_checker=rtl/common/kfs_table_answer_checker.sv
  for unit in $units; do
    [[ " $netlist_units " == *" $unit "* ]] && continue
    checker=rtl/$unit/kfs_${unit}_checker.sv
    if [ -f "$checker" ]; then
      design+=("$checker")
      if grep -q "kfs_table_answer_checker" "$checker" \
          && ! printf '%s\n' "${design[@]}" | grep -qx "$shared_checker"; then
        design+=("$shared_checker")
      fi
      upper=${unit^^}
      if grep -q 'LOG2_POINTS' "$checker"; then
        defines+=("+define+KFS_CHECKER_${upper}_SIZED")
      else
        defines+=("+define+KFS_CHECKER_${upper}")
      fi
    fi
  done
fi

bench=(dv/tb/kfs_tb_pkg.sv dv/tb/kfs_apb_if.sv dv/tb/kfs_axi_if.sv dv/tb/kfs_pins_if.sv
       dv/tb/kfs_tb_top.sv)
[ "$mode" = selftest ] || bench+=(dv/tb/kfs_bind.sv)
if [ "$mode" != selftest ] && [ -n "${COVERAGE_DIR:-}" ]; then
  bench+=(dv/tb/kfs_cover.sv)
fi

printf '%s\n' "${design[@]}" "${bench[@]}" > "$out/files.txt"
echo "build $mode LOG2_POINTS=$log2: ${#design[@]} design files, checkers: ${defines[*]:-none}"

verilator --binary --timing --assert -j "${KFS_TB_BUILD_JOBS:-2}" ${COVERAGE_DIR:+--coverage-line --coverage-user} \
  --x-initial unique --x-assign unique \
  --timescale 1ps/1ps \
  -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-PINCONNECTEMPTY \
  "${netlist_flags[@]}" --top-module kfs_tb_top -GLOG2_POINTS="$log2" \
  -Irtl/common -Irtl/dma \
  "${defines[@]}" \
  --Mdir "$out" -o Vkfs_tb_top \
  "${design[@]}" "${bench[@]}" > "$out/build.log" 2>&1 || {
    grep -E '%(Error|Warning)' "$out/build.log" | head -40
    echo "FAIL: build $mode LOG2_POINTS=$log2 (log in $out/build.log)"
    exit 1
  }
warnings=$(grep -c '%Warning' "$out/build.log" || true)
echo "build done, $warnings warnings (log in $out/build.log)"
