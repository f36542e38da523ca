#!/usr/bin/env bash
# Build and run the candidate queue unit test, with flop arrays and with the macro tiling.
set -euo pipefail
cd "$(dirname "$0")/../../../.."

build=${BUILD_DIR:-build/box}/queue
rtl=${QUEUE_RTL:-rtl/dedisp/kfs_dedisp_queue.sv}
status=0
for mode in flops macros; do
  work=${build}/${mode}
  mkdir -p "${work}"
  defines=()
  files=()
  if [[ ${mode} == macros ]]; then
    defines=(+define+KFS_ASAP7_MACROS)
    files=(rtl/common/kfs_macro_pkg.sv rtl/common/kfs_ram_sp_macro.sv rtl/common/kfs_ram_rf_macro.sv dv/macros/*.sv)
  fi
  # The shared package trips UNUSEDPARAM in a single-unit build.
  verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-fatal --x-initial unique --x-assign unique \
    -j "${KFS_TB_BUILD_JOBS:-2}" ${COVERAGE_DIR:+--coverage-line --coverage-user} --Mdir "${work}/obj" \
    --top-module tb_dedisp_queue "${defines[@]}" rtl/common/kfs_pkg.sv "${files[@]}" \
    rtl/common/kfs_ram_1r1w.sv rtl/common/kfs_ram_read_mux.sv "${rtl}" \
    dv/unit/dedisp/queue/tb_dedisp_queue.sv >"${work}/build.log" 2>&1 \
    || { cat "${work}/build.log"; exit 1; }
  "${work}/obj/Vtb_dedisp_queue" +verilator+rand+reset+2 +verilator+seed+11 \
    ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/dedisp_queue_${mode}.dat} | tee "${work}/run.log"
  grep -q "^PASS" "${work}/run.log" || status=1
done
exit "${status}"
