#!/usr/bin/env bash
# Build and run the delay curve and admission unit test at each size.
set -euo pipefail
cd "$(dirname "$0")/../../../.."

build=${BUILD_DIR:-build/dedisp_curve}
status=0
for log2_points in ${SIZES:-10 12 13}; do
  work=${build}/n${log2_points}
  mkdir -p "${work}"
  count=$(python3 dv/unit/dedisp/curve/curve_model.py generate --log2-points "${log2_points}" \
    --seed "${log2_points}" --cases "${work}/cases.hex" --curves "${work}/curves.hex" \
    --expected "${work}/expected.txt")
  # Lint runs on its own, so warnings from shared files must not stop the test build.
  verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique \
    --x-assign unique -j "${KFS_TB_BUILD_JOBS:-2}" ${COVERAGE_DIR:+--coverage-line --coverage-user} \
    --Mdir "${work}/obj" --top-module tb_curve -GLOG2_POINTS="${log2_points}" \
    rtl/common/kfs_pkg.sv rtl/common/kfs_macro_pkg.sv rtl/common/kfs_ram_sp.sv \
    rtl/common/kfs_ram_read_mux.sv rtl/common/kfs_table_answer_checker.sv \
    rtl/dedisp/kfs_dedisp_curve.sv dv/unit/dedisp/curve/tb_curve.sv >"${work}/build.log" 2>&1 \
    || { cat "${work}/build.log"; exit 1; }
  if ! "${work}/obj/Vtb_curve" +verilator+rand+reset+2 +verilator+seed+"${log2_points}" \
    ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/dedisp_curve_${log2_points}.dat} \
    +cases="${work}/cases.hex" +curves="${work}/curves.hex" +count="${count}" \
    +out="${work}/output.txt"; then
    echo "FAIL curve LOG2_POINTS=${log2_points}: simulation error"
    status=1
    continue
  fi
  python3 dv/unit/dedisp/curve/curve_model.py check --log2-points "${log2_points}" \
    --expected "${work}/expected.txt" --output "${work}/output.txt" || status=1
done
exit "${status}"
