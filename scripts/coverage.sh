#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
out=$root/build/coverage
tree=$out/tree
data=$out/data
line_goal=${COVERAGE_LINE_GOAL:-90}
branch_goal=${COVERAGE_BRANCH_GOAL:-90}

# The whole suite runs once, with coverage, and reports every test as make test
# does. Only the tests that build RTL, the scripts under dv/, must write
# coverage data.
suite=${TESTS:-$(awk '!/^#/ && NF >= 3 {printf "%s ", $1}' dv/tests/suite.txt)}
rtl_tests=$(awk -v names=" ${suite} " '!/^#/ && NF >= 3 && $3 ~ /^dv\// && index(names, " " $1 " ") {printf "%s ", $1}' dv/tests/suite.txt)
if [[ -z ${rtl_tests} ]]; then
  echo "FAIL coverage: no test that builds RTL is selected"
  exit 1
fi

# SUITE RUN
# Other work shares build/ and the source tree, so the suite runs on a snapshot
# with its own build folders. COVERAGE_REPORT_ONLY=1 reuses the last run.
suite_status=0
if [[ -z ${COVERAGE_REPORT_ONLY:-} ]]; then
  rm -rf "${data}"
  mkdir -p "${data}" "${tree}"
  rsync -a --delete --exclude /build --exclude /.git ./ "${tree}/"
  (cd "${tree}" && COVERAGE_DIR=${data} TESTS="${suite}" scripts/run_tests.sh) | tee "${out}/tests.log"
  suite_status=${PIPESTATUS[0]}
  echo "${suite_status}" >"${out}/suite_status"
elif ! suite_status=$(cat "${out}/suite_status" 2>/dev/null); then
  echo "FAIL coverage: no earlier run to report on"
  exit 1
fi

# MERGE
shopt -s nullglob
files=("${data}"/*.dat)
if [[ ${#files[@]} -eq 0 ]]; then
  echo "FAIL coverage: no coverage data in ${data}"
  exit 1
fi
verilator_coverage --write "${out}/merged.dat" "${files[@]}" || {
  echo "FAIL coverage: merge failed"
  exit 1
}
verilator_coverage --write-info "${out}/merged.info" "${out}/merged.dat" >/dev/null || {
  echo "FAIL coverage: info export failed"
  exit 1
}

# REPORT
# Cover points are named in the top-level cover module and in the cover module
# of the search run-control unit test, which reaches points the top level cannot
cover_files=dv/tb/kfs_cover.sv,dv/unit/dedisp/run/tb_dedisp_run_cover.sv
python3 - "${tree}" "${out}/merged.dat" dv/coverage/exclusions.txt "${cover_files}" \
  "${line_goal}" "${branch_goal}" "${data}" "${rtl_tests}" <<'EOF' | tee "${out}/report.txt"
import collections
import os
import re
import sys

tree, merged, exclusions_path, cover_list = sys.argv[1:5]
cover_paths = cover_list.split(",")
cover_modules = []
for cover_path in cover_paths:
    with open(os.path.join(tree, cover_path), encoding="utf-8") as handle:
        cover_modules += re.findall(r"^module\s+(\w+)", handle.read(), re.M)
cover_page = re.compile(r"v_user/(%s)(__\w+)?" % "|".join(cover_modules))
line_goal, branch_goal = float(sys.argv[5]), float(sys.argv[6])
data_dir, tests = sys.argv[7], sys.argv[8].split()
errors = []

# Each test writes <prefix>_<n>.dat, the prefix being its suite name without the last word
present = os.listdir(data_dir)
for test in tests:
    prefix = test.rsplit("_", 1)[0] + "_"
    if not any(name.startswith(prefix) and name.endswith(".dat") for name in present):
        errors.append(f"test {test} wrote no coverage data")

# POINTS
code_hits = collections.defaultdict(int)  # (file, line, column, kind, label, span) -> count
cover_hits = collections.defaultdict(int)
key_pattern = re.compile(r"^C '(.*)' (\d+)$")
with open(merged, encoding="utf-8") as handle:
    for number, text in enumerate(handle, 1):
        text = text.rstrip("\n")
        if not text or text.startswith("#"):
            continue
        match = key_pattern.match(text)
        if not match:
            errors.append(f"merged.dat line {number} not understood: {text[:80]}")
            continue
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        count = int(match.group(2))
        kind = fields.get("t")
        # The cover module takes LOG2_POINTS, so Verilator names its page per size
        if kind == "user" and cover_page.fullmatch(fields.get("page", "")):
            cover_hits[fields["o"]] += count
            continue
        if kind not in ("line", "branch"):
            continue
        path = fields["f"]
        if os.path.isabs(path):
            path = os.path.relpath(path, tree)
        if path.startswith(".."):
            errors.append(f"coverage point outside the snapshot: {fields['f']}")
            continue
        if not path.startswith("rtl/") or path.endswith("_checker.sv"):
            continue
        label = fields.get("o", "")
        span = fields.get("S", fields["l"])
        if not re.fullmatch(r"\d+(-\d+)?(,\d+(-\d+)?)*", span):
            errors.append(f"merged.dat line {number}: span {span} not understood")
            continue
        code_hits[(path, int(fields["l"]), fields.get("n", ""), kind, label, span)] += count

# EXCLUSIONS
sources = {}


def source_lines(path):
    if path not in sources:
        with open(os.path.join(tree, path), encoding="utf-8") as handle:
            sources[path] = handle.read().split("\n")
    return sources[path]


rules = []
with open(exclusions_path, encoding="utf-8") as handle:
    for number, text in enumerate(handle, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+)\s+(/.+?/(?:@[\w,]+)?(?=\s)|\S+)\s+(\S.*)$", text)
        if not match:
            errors.append(f"exclusion line {number} needs a file, a selector and a reason")
            continue
        path, selector, reason = match.groups()
        labels = None
        label_match = re.fullmatch(r"(.+)@([\w,]+)", selector)
        if label_match:
            selector, labels = label_match.group(1), set(label_match.group(2).split(","))
        if not os.path.isfile(os.path.join(tree, path)):
            errors.append(f"exclusion line {number}: no file {path}")
            continue
        if selector == "*":
            lines = None
        elif selector.startswith("/") and selector.endswith("/") and len(selector) > 2:
            pattern = re.compile(selector[1:-1])
            lines = {i + 1 for i, line in enumerate(source_lines(path)) if pattern.search(line)}
        elif re.fullmatch(r"\d+(-\d+)?", selector):
            first, _, last = selector.partition("-")
            lines = set(range(int(first), int(last or first) + 1))
        else:
            errors.append(f"exclusion line {number}: selector {selector} not understood")
            continue
        rules.append({"number": number, "path": path, "lines": lines, "labels": labels,
                      "reason": reason, "used": 0})


def excluded(point):
    for rule in rules:
        if rule["path"] != point[0] or (rule["labels"] and point[4] not in rule["labels"]):
            continue
        if rule["lines"] is None or point[1] in rule["lines"]:
            return rule
    return None


kept = {}
excluded_files = set()
for point, count in code_hits.items():
    rule = excluded(point)
    if rule is None:
        kept[point] = count
        continue
    rule["used"] += 1
    excluded_files.add(point[0])
    if count:
        errors.append(f"excluded point {point[0]}:{point[1]} ({point[4]}) was hit, "
                      f"exclusion line {rule['number']} is wrong")
# A whole-file entry is only for a file without points (a package or pure structure)
whole_files = {rule["path"] for rule in rules if rule["lines"] is None}
for path in sorted(whole_files & {point[0] for point in code_hits}):
    errors.append(f"{path} has coverage points, so it cannot carry a whole-file entry")
for rule in rules:
    if rule["lines"] is not None and not rule["used"]:
        errors.append(f"exclusion line {rule['number']} matches no coverage point")

# TABLES
per_file = collections.defaultdict(lambda: {"lines": {}, "branches": [0, 0]})
for (path, _, _, kind, label, span), count in kept.items():
    entry = per_file[path]
    for part in span.split(","):
        first, _, last = part.partition("-")
        for line in range(int(first), int(last or first) + 1):
            entry["lines"][line] = entry["lines"].get(line, False) or count > 0
    if kind == "branch" or label == "case":
        entry["branches"][0] += count > 0
        entry["branches"][1] += 1

shipped = []
for folder, _, names in os.walk(os.path.join(tree, "rtl")):
    for name in names:
        if name.endswith(".sv") and not name.endswith("_checker.sv"):
            shipped.append(os.path.relpath(os.path.join(folder, name), tree))
for path in sorted(shipped):
    # A file whose every point is excluded by line rules is accounted for
    if path not in per_file and path not in whole_files and path not in excluded_files:
        errors.append(f"{path} has no coverage point: no test reaches it, or it needs a "
                      "whole-file exclusion")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, lines_hit, lines_total, branches_hit, branches_total):
    return (f"{name:44s} {lines_hit:6d}/{lines_total:<6d} {percent(lines_hit, lines_total):6.1f}%"
            f" {branches_hit:6d}/{branches_total:<6d} {percent(branches_hit, branches_total):6.1f}%")


header = f"{'':44s} {'lines':>14s} {'':7s} {'branches':>14s}"
units = collections.defaultdict(lambda: [0, 0, 0, 0])
print("Per file")
print(header)
for path in sorted(per_file):
    entry = per_file[path]
    figures = (sum(entry["lines"].values()), len(entry["lines"]), *entry["branches"])
    print(row(path, *figures))
    unit = units[path.split("/")[1]]
    for i in range(4):
        unit[i] += figures[i]
print()
print("Per unit")
print(header)
total = [0, 0, 0, 0]
for name in sorted(units):
    print(row(name, *units[name]))
    for i in range(4):
        total[i] += units[name][i]
print(row("total", *total))

# Generated constant tables are large full cases, so the hand-written share is shown apart
written = [0, 0, 0, 0]
for path, entry in per_file.items():
    if source_lines(path)[0].startswith("// Generated"):
        continue
    figures = (sum(entry["lines"].values()), len(entry["lines"]), *entry["branches"])
    for i in range(4):
        written[i] += figures[i]
print(row("total without generated tables", *written))
print(f"exclusions: {sum(rule['used'] for rule in rules)} points by {len(rules)} rules")

# COVER POINTS
# A point named in both modules is one point, and its hits add up
named = []
for cover_path in cover_paths:
    with open(os.path.join(tree, cover_path), encoding="utf-8") as handle:
        found = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", handle.read(), re.M)
    if not found:
        errors.append(f"no cover points found in {cover_path}")
    named += [name for name in found if name not in named]
# Missed points listed in the known issues, each with its reason, are reported but do not fail
known_missed = {}
known_path = os.path.join(tree, "dv/coverage/known_missed.txt")
if os.path.exists(known_path):
    for text in open(known_path, encoding="utf-8"):
        if text.strip() and not text.startswith("#"):
            name, _, reason = text.strip().partition(" ")
            if not reason.strip():
                errors.append(f"known missed cover point {name} has no reason")
            known_missed[name] = reason.strip()
print()
print("Cover points")
for name in named:
    if name not in cover_hits:
        print(f"  {name:32s} no data")
        errors.append(f"cover point {name} is not in the coverage data")
    else:
        print(f"  {name:32s} {cover_hits[name]}")
        if not cover_hits[name] and name in known_missed:
            print(f"  {'':32s} KNOWN: {known_missed[name]}")
        elif not cover_hits[name]:
            errors.append(f"cover point {name} missed")
        elif name in known_missed:
            print(f"  {'':32s} hit now, remove it from dv/coverage/known_missed.txt")

# VERDICT
line_total = percent(total[0], total[1])
branch_total = percent(total[2], total[3])
if line_total < line_goal:
    errors.append(f"line coverage {line_total:.1f}% is under {line_goal:.0f}%")
if branch_total < branch_goal:
    errors.append(f"branch coverage {branch_total:.1f}% is under {branch_goal:.0f}%")
print()
for error in errors:
    print(f"FAIL coverage: {error}")
if errors:
    sys.exit(1)
print("PASS coverage")
EOF
report_status=${PIPESTATUS[0]}

if [[ ${suite_status} -ne 0 ]]; then
  echo "FAIL coverage: the test suite failed (log in ${out}/tests.log)"
  exit 1
fi
exit "${report_status}"
