#!/usr/bin/env bash
# Build and run the search run-control unit test, one build per size.
set -euo pipefail
cd "$(dirname "$0")/../../../.."

# KFS_RTL_ROOT names the tree whose rtl/ is tested, so a copy can be run by this script
rtl_root=${KFS_RTL_ROOT:-$PWD}
build=${BUILD_DIR:-build/dedisp_run}
model=dv/unit/dedisp/run/run_model.py
bind=dv/tb/kfs_bind.sv
[[ -f ${rtl_root}/${bind} ]] && bind=${rtl_root}/${bind}
mkdir -p "${build}"

status=0
for log2_points in $(python3 "${model}" list | awk '{print $2}' | sort -u); do
  cases=$(python3 "${model}" list | awk -v n="${log2_points}" '$2 == n {print $1}')
  if [[ -n ${CASES:-} ]]; then
    cases=$(for case in ${cases}; do [[ " ${CASES} " == *" ${case} "* ]] && echo "${case}"; done || true)
    [[ -z ${cases} ]] && continue
  fi
  work=${build}/n${log2_points}
  mkdir -p "${work}"
  design=()
  while read -r line; do
    line=${line%%#*}
    [[ ${line} == rtl/common/* || ${line} == rtl/dedisp/* ]] && design+=("${rtl_root}/${line}")
  done <"${rtl_root}/rtl/kfs.f"
  # The checker reads names inside the unit and finds the datapath accesses
  # in the bench's accumulator, which is named u_filterbank for it.
  verilator --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
    -Wno-SYNCASYNCNET --x-initial unique --x-assign unique -j "${KFS_TB_BUILD_JOBS:-2}" \
    ${COVERAGE_DIR:+--coverage-line --coverage-user} --Mdir "${work}/obj" \
    --top-module tb_dedisp_run -GLOG2_POINTS="${log2_points}" +define+KFS_CHECKER_DEDISP_SIZED \
    "${design[@]}" "${rtl_root}/rtl/common/kfs_table_answer_checker.sv" \
    "${rtl_root}/rtl/dedisp/kfs_dedisp_checker.sv" "${bind}" \
    dv/unit/dedisp/run/tb_dedisp_run_ram.sv dv/unit/dedisp/run/tb_dedisp_run_cover.sv \
    dv/unit/dedisp/run/tb_dedisp_run.sv >"${work}/build.log" 2>&1 \
    || { cat "${work}/build.log"; exit 1; }
  for case in ${cases}; do
    dir=${work}/${case}
    rm -rf "${dir}"
    mkdir -p "${dir}"
    seed=$(cksum <<<"${case}" | cut -d' ' -f1)
    python3 "${model}" generate --case "${case}" --seed "${seed}" --out "${dir}"
    start=$(date +%s)
    if ! "${work}/obj/Vtb_dedisp_run" +verilator+rand+reset+2 +verilator+seed+"$((seed % 1000 + 1))" \
      ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/dedisp_run_${case}.dat} \
      +dir="${dir}" >"${dir}/sim.log" 2>&1; then
      tail -20 "${dir}/sim.log"
      echo "FAIL ${case}: simulation error"
      status=1
      continue
    fi
    grep "^tb_dedisp_run:" "${dir}/sim.log" || true
    python3 "${model}" check --case "${case}" --out "${dir}" || status=1
    echo "${case}: $(($(date +%s) - start)) s"
  done
done
exit "${status}"
