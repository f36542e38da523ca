#!/usr/bin/env bash
# Reduced-size top-level suite: one build per size, every scenario at its size, and the reset probe.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# Half the cores, because make ci runs the unit tests and formal jobs beside it
jobs=${KFS_TB_JOBS:-$(( ($(nproc) + 1) / 2 ))}
export KFS_TB_BUILD_JOBS=${KFS_TB_BUILD_JOBS:-$(( ($(nproc) + 1) / 2 ))}
export KFS_TB_BUILD=${KFS_TB_BUILD:-$root/build/top}
# Each case runs at the size its scenario sets
unset KFS_TB_LOG2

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
  search_pulse
  search_heaviest
  search_heaviest_13
)
# Cases at full size run from dv/tb/run_full.sh, and white_noise_13 and
# full_rate_13 from syn/netlist_test
elsewhere=" full_size full_rate_full_size search_reference white_noise_13 full_rate_13 "
for file in dv/tests/cases/*.py; do
  [ -f "$file" ] || continue
  name=$(basename "$file" .py)
  [[ $name == _* ]] && continue
  [[ $elsewhere == *" $name "* ]] && continue
  [[ " ${cases[*]} " == *" $name "* ]] || cases+=("$name")
done

# CASE SIZES
# A case that does not load gets size 0 and runs last, so run_case.sh reports it
declare -A size_of
while read -r name size; do
  size_of[$name]=$size
done < <(python3 - "${cases[@]}" <<'EOF'
import sys
sys.path.insert(0, 'dv/model')
from kfs_model import scenario
for name in sys.argv[1:]:
    try:
        size = scenario.load(name)['log2_points']
    except Exception:
        size = 0
    print(name, size)
EOF
)
# A larger case would make every CI run build at that size, so it must be run elsewhere
largest=13
sizes=$(for name in "${cases[@]}"; do echo "${size_of[$name]:-0}"; done | sort -nu \
  | awk -v largest=$largest '$1 > 0 && $1 <= largest')

mkdir -p "$KFS_TB_BUILD"
log=$KFS_TB_BUILD/suite.log
: > "$log"

# Directed reset probe runs on the first scenario's stimulus
run_one() {
  if [ "$1" = reset_probe ]; then
    KFS_TB_LABEL=reset_probe dv/tb/run_case.sh white_noise +test=reset_probe
    return
  fi
  dv/tb/run_case.sh "$1"
}
export -f run_one

# BUILDS AND RUNS
# The builds run one after another, and the cases of a size join the run queue
# as soon as its build is done, so the later builds overlap the earlier runs.
# Cases of a size that does not build fail without running.
{
  for size in $sizes; do
    echo "== build LOG2_POINTS=$size" >&2
    built=1
    dv/tb/build.sh "$size" rtl >&2 || built=0
    for name in "${cases[@]}"; do
      [ "${size_of[$name]:-0}" = "$size" ] || continue
      if [ $built -eq 1 ]; then
        echo "$name"
      else
        echo "FAIL: $name: top-level testbench did not build at LOG2_POINTS=$size" >> "$log"
      fi
    done
    if [ "$size" = 10 ]; then
      if [ $built -eq 1 ]; then
        echo reset_probe
      else
        echo "FAIL: reset_probe: top-level testbench did not build at LOG2_POINTS=10" >> "$log"
      fi
    fi
  done
  for name in "${cases[@]}"; do
    size=${size_of[$name]:-0}
    if [ "$size" = 0 ]; then
      echo "$name"
    elif [ "$size" -gt $largest ]; then
      echo "FAIL: $name: LOG2_POINTS=$size is above the suite's largest size, $largest" >> "$log"
    fi
  done
} | xargs -P "$jobs" -I{} bash -c 'run_one {}' >> "$log" 2>&1
cat "$log"

# Cases listed as top/<case> in the known-issues list fail without failing the suite
passed=$(grep -c '^PASS' "$log")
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
done < <(sed -n 's/^FAIL: \([^ :]*\).*/\1/p' "$log")
echo "top-level: $passed passed, $known known issues, $failed failed"
[ "$failed" -eq 0 ] && [ $((passed + known)) -eq $((${#cases[@]} + 1)) ]
