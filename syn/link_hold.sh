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
  run_sta receive "${corner}_receive"
  references="$(awk '$1 == "reference" {print $2}' "$work/${corner}_send.log" "$work/${corner}_receive.log")"
  KFS_LINK_REFERENCES="$references" run_sta joined "${corner}_joined"
done

# COMPOSITION
# A link counts where both pieces meet hold at its ports alone and the skew is
# within the budget, the constraint file's link_skew. Rows past the budget are
# shown but not checked.
cd "$work"
awk -v sdc="$sdc" '
  function number(text) {
    return text ~ /^-?[0-9]+(\.[0-9]+)?$/
  }
  $1 == "link_skew" {
    budget = $2
  }
  FNR == 1 {
    split(FILENAME, name, /[_.]/)
    corner = name[1]
  }
  $1 == "links" {
    links = $2
    chains = $4
  }
  $1 == "send" || $1 == "receive" {
    slack[corner, $1, $2] = $4
    label[$2] = $3
  }
  $1 == "joined" {
    joined[corner, $2, $3] = $4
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
    printf "link_hold: skew budget %.2f ps, link_skew of %s\n", budget, sdc
    split("BC WC", corners, " ")
    for (c = 1; c <= 2; c++) {
      for (link = 0; link < links; link++) {
        if (!number(slack[corners[c], "send", link]) || !number(slack[corners[c], "receive", link])) {
          unread = unread " " corners[c] "/" link
        }
        for (row = 0; row < chains; row++) {
          if (!number(joined[corners[c], row, link]) || !number(skew[corners[c], row])) {
            unread = unread " " corners[c] "/" row "/" link
          }
        }
      }
    }
    if (links == 0 || unread != "") {
      print "link_hold: reports not readable (corner/link, corner/chain/link):" substr(unread, 1, 120) " (logs in build/link_hold)"
      exit 2
    }

    printf "%-6s %-18s %8s %7s %8s %8s %8s  %s\n", "corner", "skew chain", "skew", "links",
      "send", "receive", "joined", "worst link"
    for (c = 1; c <= 2; c++) {
      corner = corners[c]
      checked_corner = 0
      for (row = 0; row < chains; row++) {
        within = skew[corner, row] <= budget + 0
        counted = 0
        worst = ""
        for (link = 0; link < links; link++) {
          send = slack[corner, "send", link]
          receive = slack[corner, "receive", link]
          if (send < 0 || receive < 0) {
            continue
          }
          counted++
          value = joined[corner, row, link]
          if (worst == "" || value < joined[corner, row, worst]) {
            worst = link
          }
          if (within && value < 0) {
            failed++
            if (failed <= 12) {
              failures = failures sprintf("link_hold: FAIL %s %s at skew %.2f ps: send %.2f, receive %.2f, joined %.2f\n",
                corner, label[link], skew[corner, row], send, receive, value)
            }
          }
        }
        checked_corner += within ? counted : 0
        note = within ? "" : " (past the budget, not checked)"
        if (worst == "") {
          printf "%-6s %-18s %8.2f %7d %8s %8s %8s %s\n", corner, cells[row], skew[corner, row], 0,
            "-", "-", "-", note
        } else {
          printf "%-6s %-18s %8.2f %7d %8.2f %8.2f %8.2f  %s%s\n", corner, cells[row], skew[corner, row],
            counted, slack[corner, "send", worst], slack[corner, "receive", worst], joined[corner, row, worst],
            label[worst], note
        }
      }
      if (checked_corner == 0) {
        print "link_hold: no link at " corner " meets hold alone on both sides, so nothing was checked"
        exit 2
      }
    }
    if (failed > 0) {
      printf "%s", failures
      print "link_hold: FAIL " failed " checks of links that meet hold alone on both sides fail joined" \
        (failed > 12 ? " (first 12 shown)" : "")
      exit 1
    }
    print "link_hold: PASS"
  }
' netlist.log BC_send.log BC_receive.log BC_joined.log WC_send.log WC_receive.log WC_joined.log
