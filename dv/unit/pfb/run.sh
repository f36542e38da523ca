#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
sizes=${*:-"10 12"}
status=0
common=""
for file in kfs_macro_pkg.sv kfs_ram_sp_macro.sv; do
  if [ -f "$root/rtl/common/$file" ]; then
    common="$common $root/rtl/common/$file"
  fi
done
for size in $sizes; do
  build="$root/build/pfb/l$size"
  mkdir -p "$build"
  python3 "$root/dv/unit/pfb/pfb_model.py" --log2-points "$size" --seed "$size" --out "$build/vec"
  verilator --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-PROCASSINIT -Wno-SYNCASYNCNET \
    --x-initial unique --x-assign unique -j 2 ${COVERAGE_DIR:+--coverage-line --coverage-user} \
    "$root/dv/unit/pfb/shared.vlt" -GLOG2_POINTS="$size" --top-module tb_pfb -Mdir "$build/obj" \
    "$root/rtl/common/kfs_pkg.sv" $common "$root/rtl/common/kfs_ram_sp.sv" "$root/rtl/common/kfs_ram_read_mux.sv" \
    "$root/rtl/pfb/kfs_pfb_memory.sv" "$root/rtl/pfb/kfs_pfb_lane.sv" \
    "$root/rtl/pfb/kfs_pfb.sv" "$root/rtl/pfb/kfs_pfb_checker.sv" "$root/rtl/common/kfs_table_answer_checker.sv" \
    "$root/dv/unit/pfb/tb_pfb.sv" >"$build/build.log" 2>&1 || {
    cat "$build/build.log"
    exit 1
  }
  if ! "$build/obj/Vtb_pfb" +verilator+rand+reset+2 +verilator+seed+"$size" ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/pfb_$size.dat} +vec="$build/vec" \
    | tee "$build/sim.log"; then
    status=1
  fi
  grep -q '^PASS' "$build/sim.log" || status=1
done
exit $status
