#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../../.."

build=${DMA_BUILD:-build/dma}
mkdir -p "${build}"
log2_points=${LOG2_POINTS:-10}
pkg=${KFS_PKG:-rtl/common/kfs_pkg.sv}

build_tb() {
  local size=$1
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 ${COVERAGE_DIR:+--coverage-line --coverage-user} \
    --x-initial unique --x-assign unique \
    -Irtl/dma -GLOG2_POINTS="${size}" --top-module tb_dma -Mdir "${build}/obj_${size}" -o tb_dma \
    "${pkg}" rtl/common/kfs_ram_1r1w.sv rtl/common/kfs_ram_read_mux.sv \
    rtl/dma/kfs_dma_fifo.sv rtl/dma/kfs_dma_ingest.sv rtl/dma/kfs_dma_ring.sv \
    rtl/dma/kfs_dma_axi_write.sv rtl/dma/kfs_dma.sv rtl/dma/kfs_dma_checker.sv \
    dv/unit/dma/tb_dma.sv >"${build}/build_${size}.log" 2>&1 || {
    tail -n 30 "${build}/build_${size}.log"
    echo "FAIL build LOG2_POINTS=${size}"
    exit 1
  }
}

build_tb "${log2_points}"
[[ -z "${QUICK:-}" ]] && build_tb 14

passed=0
failed=0
run() {
  local size=$1 test=$2 seed=$3
  local log=${build}/${test}_${seed}.log
  if timeout 600 "${build}/obj_${size}/tb_dma" +test="${test}" +seed="${seed}" \
    +verilator+seed+"${seed}" +verilator+rand+reset+2 ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/dma_${size}_${test}_${seed}.dat} >"${log}" 2>&1 && grep -q "^PASS" "${log}"; then
    passed=$((passed + 1))
    grep "^PASS" "${log}"
  else
    failed=$((failed + 1))
    echo "FAIL ${test} seed ${seed}, last lines of ${log}:"
    tail -n 15 "${log}" | sed 's/^/    /'
  fi
}

for seed in 1 2 3; do
  run "${log2_points}" random "${seed}"
done
run "${log2_points}" overload 11
run "${log2_points}" ring_full 4
run "${log2_points}" fifo_overflow 5
run "${log2_points}" source_abort 6
run "${log2_points}" source_abort 7
run "${log2_points}" refused_start 24
run "${log2_points}" refused_start 25
run "${log2_points}" burstless_abort 13
run "${log2_points}" stray_response 14
run "${log2_points}" aw_cycle 16
run "${log2_points}" wlast_cycle 17
run "${log2_points}" before_wlast 18
run "${log2_points}" exokay 19
run "${log2_points}" bid 20
run "${log2_points}" recovery_fault 21
run "${log2_points}" presented_error 22
run "${log2_points}" presented_halt 23
run "${log2_points}" irq_settings 15
run "${log2_points}" axi_error 8
run "${log2_points}" reset 9
run "${log2_points}" geometry_held 26
run "${log2_points}" geometry_early 27
run "${log2_points}" size_below_head 28
run 14 throughput 10
run 14 throughput 12

echo "dma: ${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
