#!/usr/bin/env bash
# Build and run the separation unit test at each size.
set -euo pipefail
cd "$(dirname "$0")/../../.."

build=build/separate
mkdir -p "${build}"
status=0
for log2_points in ${SIZES:-10 11 12}; do
  work=${build}/n${log2_points}
  mkdir -p "${work}"
  count=$(python3 dv/unit/separate/separate_model.py generate --log2-points "${log2_points}" \
    --seed "${log2_points}" --vectors "${work}/vectors.hex" --expected "${work}/expected.npy")
  # Lint runs on its own, so warnings from shared files must not stop the test build.
  verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique -j 2 ${COVERAGE_DIR:+--coverage-line --coverage-user} \
    --Mdir "${work}/obj" --top-module tb_separate -GLOG2_POINTS="${log2_points}" \
    rtl/common/kfs_pkg.sv rtl/common/kfs_macro_pkg.sv rtl/common/kfs_ram_sp.sv rtl/common/kfs_ram_read_mux.sv \
    rtl/separate/kfs_separate_frame.sv rtl/separate/kfs_separate_half.sv rtl/separate/kfs_separate_pair.sv \
    rtl/separate/kfs_separate.sv \
    rtl/separate/kfs_separate_checker.sv dv/unit/separate/tb_separate.sv >"${work}/build.log" 2>&1 \
    || { cat "${work}/build.log"; exit 1; }
  if ! "${work}/obj/Vtb_separate" +verilator+rand+reset+2 +verilator+seed+"${log2_points}" ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/separate_${log2_points}.dat} \
    +vectors="${work}/vectors.hex" +count="${count}" +out="${work}/output.txt"; then
    echo "FAIL separate LOG2_POINTS=${log2_points}: simulation error"
    status=1
    continue
  fi
  python3 dv/unit/separate/separate_model.py check --log2-points "${log2_points}" \
    --expected "${work}/expected.npy" --output "${work}/output.txt" || status=1
done
exit "${status}"
