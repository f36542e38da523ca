#!/usr/bin/env bash
# Build and run the Stokes unit test.
set -euo pipefail
cd "$(dirname "$0")/../../.."

work=build/stokes
mkdir -p "${work}"
count=$(python3 dv/unit/stokes/stokes_model.py generate --seed 7 \
  --vectors "${work}/vectors.hex" --expected "${work}/expected.npy")
# Lint runs on its own, so warnings from shared files must not stop the test build.
verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique \
  --x-assign unique -j 2 ${COVERAGE_DIR:+--coverage-line --coverage-user} --Mdir "${work}/obj" --top-module tb_stokes \
  rtl/common/kfs_pkg.sv rtl/stokes/kfs_stokes_channel.sv rtl/stokes/kfs_stokes_frame.sv \
  rtl/stokes/kfs_stokes.sv dv/unit/stokes/tb_stokes.sv \
  >"${work}/build.log" 2>&1 || { cat "${work}/build.log"; exit 1; }
"${work}/obj/Vtb_stokes" +verilator+rand+reset+2 +verilator+seed+7 ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/stokes_7.dat} +vectors="${work}/vectors.hex" \
  +count="${count}" +out="${work}/output.txt" || { echo "FAIL stokes: simulation error"; exit 1; }
python3 dv/unit/stokes/stokes_model.py check --expected "${work}/expected.npy" \
  --output "${work}/output.txt"
