#!/usr/bin/env bash
# Reduced-size top-level suite: one build, then every scenario and the directed reset probe.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export KFS_TB_LOG2=10

# Half the cores, because make ci runs the unit tests and formal jobs beside it
jobs=${KFS_TB_JOBS:-$(( ($(nproc) + 1) / 2 ))}
export KFS_TB_BUILD_JOBS=${KFS_TB_BUILD_JOBS:-$(( ($(nproc) + 1) / 2 ))}

# Scenarios the suite must run; a missing one fails
cases=(
  white_noise
  tones_dc_nyquist
  square_overflow
  commit_running
  late_arm
  ring_full
  axi_error
  reset_mid_spectrum
  stop_restart
  valid_drop
  taint_first_block
  full_rate
  halt_aw_cycle
  halt_wlast_cycle
  halt_before_wlast
  halt_duplicate_idle
  halt_duplicate_busy
  halt_exokay
  halt_bid
  halt_in_recovery
  halt_reset_running
)
# Cases at full size run from dv/tb/run_full.sh, and those at 13 from syn/netlist_test
full_size=(full_size full_rate_full_size)
other_size=(white_noise_13 full_rate_13)
for file in dv/tests/cases/*.py; do
  [ -f "$file" ] || continue
  name=$(basename "$file" .py)
  [[ $name == _* ]] && continue
  [[ " ${full_size[*]} ${other_size[*]} " == *" $name "* ]] && continue
  [[ " ${cases[*]} " == *" $name "* ]] || cases+=("$name")
done

mkdir -p build/top
if ! dv/tb/build.sh "$KFS_TB_LOG2" rtl; then
  echo "FAIL: top-level testbench did not build"
  echo "0 passed, $((${#cases[@]} + 1)) failed"
  exit 1
fi

# Directed reset probe runs on the first scenario's stimulus
run_one() {
  if [ "$1" = reset_probe ]; then
    KFS_TB_LABEL=reset_probe dv/tb/run_case.sh white_noise +test=reset_probe
    return
  fi
  dv/tb/run_case.sh "$1"
}
export -f run_one

printf '%s\n' "${cases[@]}" reset_probe \
  | xargs -P "$jobs" -I{} bash -c 'run_one {}' > build/top/suite.log 2>&1
cat build/top/suite.log

# Cases listed as top/<case> in the known-issues list fail without failing the suite
passed=$(grep -c '^PASS' build/top/suite.log)
failed=0
known=0
while read -r label; do
  reason=$(grep -P "^top/${label}\t" dv/tests/known_failures.txt | cut -f2-)
  if [ -n "$reason" ]; then
    echo "KNOWN: $label: $reason"
    known=$((known + 1))
  else
    failed=$((failed + 1))
  fi
done < <(sed -n 's/^FAIL: \([^ :]*\).*/\1/p' build/top/suite.log)
echo "top-level: $passed passed, $known known issues, $failed failed"
[ "$failed" -eq 0 ] && [ $((passed + known)) -eq $((${#cases[@]} + 1)) ]
