#!/usr/bin/env python3
"""Reads a finished layout's reports and fails on any unmet sign-off item."""
import json
import os
import re
import subprocess
import sys
from pathlib import Path

work = Path(sys.argv[1])
unit = sys.argv[2]
base = f"asap7/{unit}/base"
logs = work / "logs" / base
reports = work / "reports" / base
failures = []


def metric(stage_file, key):
    path = logs / stage_file
    if not path.exists():
        failures.append(f"{path.name} missing")
        return None
    data = json.loads(path.read_text())
    if key not in data:
        failures.append(f"{key} missing from {path.name}")
        return None
    return data[key]


# ROUTER
drc = metric("5_2_route.json", "detailedroute__route__drc_errors")
if drc is not None and drc != 0:
    failures.append(f"router DRC violations: {drc}")
drc_report = reports / "5_route_drc.rpt"
if drc_report.exists() and drc_report.stat().st_size > 0:
    failures.append(f"router DRC report not empty: {drc_report}")

# SIGN-OFF STA
sta_log = work / "sta.log"
script = Path(__file__).resolve().parent / "pnr_sta.tcl"
with open(sta_log, "w") as log:
    subprocess.run(
        ["make", "-f", f"{os.environ.get('FLOW_HOME', '/opt/orfs/flow')}/Makefile",
         "--no-print-directory", "run", f"RUN_SCRIPT={script}", "RUN_LOG_NAME_STEM=kfs_sta"],
        stdout=log, stderr=subprocess.STDOUT, check=False)
lines = [l.split()[1:] for l in sta_log.read_text().splitlines() if l.startswith("KFS ")]
items = {}
for fields in lines:
    items.setdefault(fields[0], []).append(fields[1:])
if "done" not in items:
    failures.append("sign-off STA did not finish (see sta.log)")
parasitics = {fields[0]: fields[1] for fields in items.get("parasitics", []) if len(fields) == 2}
if parasitics != {"WC": "spef", "BC": "spef"}:
    failures.append(f"extracted parasitics per corner: {parasitics or 'none'}")

slacks = {}
for kind in ("setup_ws", "hold_ws"):
    corners = {c: float(v) for c, v in items.get(kind, [])}
    if set(corners) != {"WC", "BC"}:
        failures.append(f"{kind}: corners {sorted(corners)} instead of BC and WC")
    for corner, slack in corners.items():
        slacks[(kind, corner)] = slack
        if slack < 0:
            failures.append(f"{kind} {corner}: {slack:.1f} ps")

unrouted = items.get("unrouted_nets")
if not unrouted:
    failures.append("unrouted net count missing")
elif int(unrouted[0][0]) != 0:
    failures.append(f"unrouted nets: {unrouted[0][0]}")

# Every port needs its own minimum and maximum delay in the written SDC
sdc = work / "results" / base / "6_final.sdc"
delays = set()
if sdc.exists():
    for line in sdc.read_text().splitlines():
        match = re.match(
            r"set_(input|output)_delay .*-(min|max) .*get_ports (?:\{([^}]+)\}|(\S+?))\]\s*$", line)
        if match:
            for name in (match.group(3) or match.group(4)).split():
                delays.add((match.group(1), match.group(2), name))
else:
    failures.append("6_final.sdc missing")
ports = [("input", p[0]) for p in items.get("input", [])] + [("output", p[0]) for p in items.get("output", [])]
if not ports:
    failures.append("port list missing")
missing = [f"{d} {n} {k}" for d, n in ports for k in ("min", "max") if (d, k, n) not in delays]
if missing:
    failures.append(f"{len(missing)} port delays missing, first {missing[0]}")

placed = metric("3_5_place_dp.json", "detailedplace__design__instance__count__stdcell")
cells = metric("6_report.json", "finish__design__instance__count__stdcell")
area = metric("6_report.json", "finish__design__instance__area")
print(f"{unit}: {placed} cells placed, {cells} final, {area} um2, DRC {drc}, "
      + ", ".join(f"{k} {c} {v:.1f}" for (k, c), v in sorted(slacks.items())))
for failure in failures:
    print(f"{unit}: FAIL {failure}")
sys.exit(1 if failures else 0)
