#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/sk_integrator
here=$root/dv/unit/sk_integrator
mkdir -p "$build"
export SK_THRESHOLD_CACHE=$build/thresholds.txt

# The shared package trips UNUSEDPARAM in any single-unit build, and the
# testbench's disable iff on rst_n trips SYNCASYNCNET.
verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
  --x-assign unique --x-initial unique -j 2 ${COVERAGE_DIR:+--coverage-line --coverage-user} \
  -GLOG2_POINTS=10 --top-module tb_sk_integrator -Mdir "$build/obj" -o sim \
  "$root/rtl/common/kfs_pkg.sv" "$root/rtl/common/kfs_ram_sp.sv" "$root/rtl/common/kfs_ram_read_mux.sv" \
  "$root/rtl/sk/kfs_sk_eval.sv" "$root/rtl/sk/kfs_sk_schedule.sv" \
  "$root/rtl/sk/kfs_sk_channel.sv" "$root/rtl/sk/kfs_sk_control.sv" "$root/rtl/sk/kfs_sk.sv" \
  "$root/rtl/integrator/kfs_integrator.sv" \
  "$root/rtl/sk/kfs_sk_checker.sv" "$root/rtl/integrator/kfs_integrator_checker.sv" \
  "$here/tb_sk_integrator.sv" > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo FAIL; exit 1; }

cases=${CASES:-"release m256 restart stop s2sat count long lost_restart lost_stop"}
failed=0
for name in $cases; do
  dir=$build/$name
  rm -rf "$dir"
  python3 "$here/sk_model.py" gen "$name" "$dir"
  if ! "$build/obj/sim" +verilator+rand+reset+2 +verilator+seed+7 ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/sk_integrator_$name.dat} +dir="$dir" $(cat "$dir/args.txt") \
      > "$dir/sim.log" 2>&1; then
    tail -5 "$dir/sim.log"
    echo "$name: FAIL (simulation)"
    failed=1
    continue
  fi
  python3 "$here/sk_model.py" check "$name" "$dir" || failed=1
done

if [ $failed -ne 0 ]; then
  echo FAIL
  exit 1
fi
echo PASS
