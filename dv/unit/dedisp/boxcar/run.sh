#!/usr/bin/env bash
# Build and run the boxcar and selection unit test against the Python model.
set -euo pipefail
cd "$(dirname "$0")/../../../.."

build=${BUILD_DIR:-build/box}/boxcar
here=dv/unit/dedisp/boxcar
boxcar=${BOXCAR_RTL:-rtl/dedisp/kfs_dedisp_boxcar.sv}
select=${SELECT_RTL:-rtl/dedisp/kfs_dedisp_select.sv}
mkdir -p "${build}"

# The shared package trips UNUSEDPARAM in a single-unit build, and the
# monitors that sample rst_n trip SYNCASYNCNET.
verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Wno-fatal --x-initial unique --x-assign unique \
  -j "${KFS_TB_BUILD_JOBS:-2}" ${COVERAGE_DIR:+--coverage-line --coverage-user} --Mdir "${build}/obj" \
  --top-module tb_dedisp_boxcar rtl/common/kfs_pkg.sv "${boxcar}" "${select}" "${here}/tb_dedisp_boxcar.sv" \
  >"${build}/build.log" 2>&1 || { cat "${build}/build.log"; exit 1; }

status=0
for seed in ${SEEDS:-1 2}; do
  work=${build}/seed${seed}
  python3 "${here}/boxcar_model.py" generate "${work}" --seed "${seed}"
  if ! "${build}/obj/Vtb_dedisp_boxcar" +verilator+rand+reset+2 +verilator+seed+"${seed}" \
    ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/dedisp_boxcar_${seed}.dat} \
    +dir="${work}" $(cat "${work}/args.txt") >"${work}/sim.log" 2>&1; then
    tail -5 "${work}/sim.log"
    echo "FAIL dedisp_boxcar seed ${seed}: simulation error"
    status=1
    continue
  fi
  grep "^run\|^ERROR" "${work}/sim.log" || true
  grep -q "^DONE" "${work}/sim.log" || status=1
  python3 "${here}/boxcar_model.py" check "${work}" --seed "${seed}" || status=1
done
exit "${status}"
