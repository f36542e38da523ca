#!/usr/bin/env bash
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
work="$root/build/link_hold"
sdc="${KFS_LINK_SDC:-$root/syn/constraint.sdc}"
lib_dir="${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM"

if ! command -v sta > /dev/null; then
  echo "link_hold: sta not found" >&2
  exit 2
fi
if [ ! -f "$sdc" ]; then
  echo "link_hold: $sdc not found" >&2
  exit 2
fi
rm -rf "$work"
mkdir -p "$work"

run_sta() {
  KFS_LINK_WORK="$work" KFS_LINK_SDC="$sdc" KFS_LINK_STEP="$1" \
    sta -no_init -exit "$root/syn/link_hold.tcl" > "$work/$2.log" 2>&1
}

if ! run_sta netlist netlist || [ ! -s "$work/link_hold.v" ]; then
  echo "link_hold: netlist not written (see $work/netlist.log)" >&2
  exit 2
fi

# CORNERS
# The flow's BC and WC Liberty files of the two cell groups in the netlist
for corner in BC WC; do
  case $corner in
    BC) libs="$lib_dir/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib" ;;
    WC) libs="$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" ;;
  esac
  for lib in $libs; do
    if [ ! -f "$lib" ]; then
      echo "link_hold: $lib not found" >&2
      exit 2
    fi
  done
  export KFS_LINK_LIBS="$libs"
  run_sta send "${corner}_send"
  period="$(awk '$1 == "clk_period" {print $2}' "$work/${corner}_send.log")"
  if ! [[ $period =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
    echo "link_hold: no clock clk in $sdc, so the period is unknown (see $work/${corner}_send.log)" >&2
    exit 2
  fi
  run_sta receive "${corner}_receive"
  references="$(awk '$1 == "reference" {print $2}' "$work/${corner}_send.log" "$work/${corner}_receive.log")"
  KFS_LINK_PERIOD="$period" KFS_LINK_REFERENCES="$references" run_sta joined "${corner}_joined"
done

# COMPOSITION
# A link counts in a hold or removal check where both pieces meet it at their
# ports alone and the skew is within the budget, the constraint file's
# link_skew. Links that fail alone are listed by name. Rows past the budget are
# shown but not checked, and recovery is only shown, because the skew chains
# delay the receiver and favour it.
cd "$work"
awk -v sdc="$sdc" '
  function number(text) {
    return text ~ /^-?[0-9]+(\.[0-9]+)?$/
  }
  function checks_of(link) {
    return link < links - resets ? "hold" : "removal recovery"
  }
  $1 == "link_skew" {
    budget = $2
  }
  $1 == "clk_period" {
    period = $2
  }
  FNR == 1 {
    split(FILENAME, name, /[_.]/)
    corner = name[1]
  }
  $1 == "links" {
    links = $2
    chains = $4
    resets = $6
  }
  $1 == "send" || $1 == "receive" {
    slack[corner, $4, $1, $2] = $5
    label[$2] = $3
  }
  $1 == "joined" {
    joined[corner, $4, $2, $3] = $5
  }
  $1 == "skew" {
    skew[corner, $2] = $3
    cells[$2] = $4 == "" ? "none" : $4
  }
  END {
    if (!number(budget)) {
      print "link_hold: no link_skew in " sdc ", so the skew budget is unknown"
      exit 2
    }
    printf "link_hold: period %.2f ps and skew budget %.2f ps, from %s\n", period, budget, sdc
    split("BC WC", corners, " ")
    for (c = 1; c <= 2; c++) {
      for (link = 0; link < links; link++) {
        count = split(checks_of(link), checks, " ")
        for (k = 1; k <= count; k++) {
          key = corners[c] SUBSEP checks[k]
          send = slack[key, "send", link]
          receive = slack[key, "receive", link]
          if (!number(send) || !number(receive)) {
            unread = unread " " corners[c] "/" checks[k] "/" link
          } else if (send < 0 || receive < 0) {
            skipped = skipped sprintf("link_hold: %s %s %s fails alone, send %.2f, receive %.2f, so it is not joined\n",
              corners[c], checks[k], label[link], send, receive)
          }
          for (row = 0; row < chains; row++) {
            if (!number(joined[key, row, link]) || !number(skew[corners[c], row])) {
              unread = unread " " corners[c] "/" checks[k] "/" row "/" link
            }
          }
        }
      }
    }
    if (links == 0 || resets == 0 || unread != "") {
      print "link_hold: reports not readable (corner/check/link, corner/check/chain/link):" substr(unread, 1, 120) \
        " (logs in build/link_hold)"
      exit 2
    }
    printf "%s", skipped

    printf "%-6s %-9s %-18s %8s %7s %8s %8s %8s  %s\n", "corner", "check", "skew chain", "skew", "links",
      "send", "receive", "joined", "worst link"
    split("hold removal recovery", kinds, " ")
    for (c = 1; c <= 2; c++) {
      corner = corners[c]
      for (k = 1; k <= 3; k++) {
        check = kinds[k]
        key = corner SUBSEP check
        shown = check == "recovery"
        checked_corner = 0
        for (row = 0; row < chains; row++) {
          within = skew[corner, row] <= budget + 0
          counted = 0
          worst = ""
          for (link = 0; link < links; link++) {
            if (index(checks_of(link), check) == 0) {
              continue
            }
            send = slack[key, "send", link]
            receive = slack[key, "receive", link]
            if (send < 0 || receive < 0) {
              continue
            }
            counted++
            value = joined[key, row, link]
            if (worst == "" || value < joined[key, row, worst]) {
              worst = link
            }
            if (within && !shown && value < 0) {
              failed++
              failed_check[check]++
              if (failed_check[check] <= 6) {
                failures = failures sprintf("link_hold: FAIL %s %s %s at skew %.2f ps: send %.2f, receive %.2f, joined %.2f\n",
                  corner, check, label[link], skew[corner, row], send, receive, value)
              }
            }
          }
          checked_corner += within ? counted : 0
          note = shown ? " (shown, not checked)" : within ? "" : " (past the budget, not checked)"
          if (worst == "") {
            printf "%-6s %-9s %-18s %8.2f %7d %8s %8s %8s %s\n", corner, check, cells[row], skew[corner, row], 0,
              "-", "-", "-", note
          } else {
            printf "%-6s %-9s %-18s %8.2f %7d %8.2f %8.2f %8.2f  %s%s\n", corner, check, cells[row], skew[corner, row],
              counted, slack[key, "send", worst], slack[key, "receive", worst], joined[key, row, worst],
              label[worst], note
          }
        }
        if (!shown && checked_corner == 0) {
          print "link_hold: no link at " corner " meets " check " alone on both sides, so nothing was checked"
          exit 2
        }
      }
    }
    if (failed > 0) {
      printf "%s", failures
      printf "link_hold: FAIL %d hold and %d removal checks of links that meet them alone on both sides fail joined (first 6 of each shown)\n",
        failed_check["hold"], failed_check["removal"]
      exit 1
    }
    print "link_hold: PASS"
  }
' netlist.log BC_send.log BC_receive.log BC_joined.log WC_send.log WC_receive.log WC_joined.log
