#!/usr/bin/env bash
# RAM wrapper test, once with flop arrays and once with the macro tiling.
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${root}/build/ram
mkdir -p "${build}"
status=0
for mode in flops macros; do
  defines=()
  files=()
  if [[ ${mode} == macros ]]; then
    defines=(+define+KFS_ASAP7_MACROS)
    files=("${root}/rtl/common/kfs_macro_pkg.sv" "${root}/rtl/common/kfs_ram_sp_macro.sv"
      "${root}/rtl/common/kfs_ram_rf_macro.sv" "${root}"/dv/macros/*.sv)
  fi
  verilator --binary --timing --assert -Wno-fatal -j 2 ${COVERAGE_DIR:+--coverage-line --coverage-user} -Mdir "${build}/${mode}" --top-module tb_ram \
    "${defines[@]}" "${root}/rtl/common/kfs_pkg.sv" "${files[@]}" "${root}/rtl/common/kfs_ram_sp.sv" "${root}/rtl/common/kfs_ram_1r1w.sv" \
    "${root}/rtl/common/kfs_ram_read_mux.sv" \
    "${root}/dv/unit/ram/tb_ram.sv" >"${build}/${mode}_build.log" 2>&1 || { cat "${build}/${mode}_build.log"; exit 1; }
  "${build}/${mode}/Vtb_ram" +verilator+rand+reset+2 +verilator+seed+5 ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/ram_${mode}.dat} | tee "${build}/${mode}_run.log"
  grep -q "^PASS" "${build}/${mode}_run.log" || status=1
done
exit "${status}"
