#!/usr/bin/env bash
# Build and run the dedispersion walk unit test, one build per size.
set -euo pipefail
cd "$(dirname "$0")/../../../.."

build=${WALK_BUILD:-build/walk}
model=dv/unit/dedisp/walk/walk_model.py
status=0
for log2_points in ${SIZES:-10 12 13}; do
  work=${build}/n${log2_points}
  mkdir -p "${work}"
  # Lint runs on its own, so warnings from shared files must not stop the test build.
  verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
    -j "${KFS_TB_BUILD_JOBS:-2}" ${COVERAGE_DIR:+--coverage-line --coverage-user} --Mdir "${work}/obj" \
    --top-module tb_dedisp_walk -GLOG2_POINTS="${log2_points}" \
    rtl/common/kfs_pkg.sv rtl/common/kfs_rst_sync.sv rtl/dedisp/kfs_dedisp_port.sv rtl/dedisp/kfs_dedisp_walk_frame.sv \
    rtl/dedisp/kfs_dedisp_walk_lane.sv rtl/dedisp/kfs_dedisp_walk.sv \
    dv/unit/dedisp/walk/tb_dedisp_walk.sv >"${work}/build.log" 2>&1 \
    || { cat "${work}/build.log"; exit 1; }
  for case in $(python3 "${model}" list | awk -v n="${log2_points}" '$2 == n {print $1}'); do
    if [[ -n ${CASES:-} && " ${CASES} " != *" ${case} "* ]]; then
      continue
    fi
    dir=${work}/${case}
    mkdir -p "${dir}"
    seed=$(cksum <<<"${case}" | cut -d' ' -f1)
    plusargs=$(python3 "${model}" generate --case "${case}" --seed "${seed}" --out "${dir}")
    # shellcheck disable=SC2086
    if ! "${work}/obj/Vtb_dedisp_walk" +verilator+rand+reset+2 +verilator+seed+"$((seed % 1000 + 1))" \
      ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/dedisp_walk_${case}.dat} \
      ${plusargs} +dir="${dir}" +dump="${dir}/dump.txt" >"${dir}/sim.log" 2>&1; then
      tail -20 "${dir}/sim.log"
      echo "FAIL ${case}: simulation error"
      status=1
      continue
    fi
    grep "tb_dedisp_walk:" "${dir}/sim.log" || true
    python3 "${model}" check --case "${case}" --out "${dir}" --dump "${dir}/dump.txt" || status=1
  done
done
exit "${status}"
