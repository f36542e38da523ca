#!/usr/bin/env python3
import json
import os
import re
import sys
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SYNTH = ROOT / "build" / "synth"
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
MACRO_LIBS = FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM"

UNITS = [
    "kfs_ingress",
    "kfs_pfb",
    "kfs_fft",
    "kfs_separate",
    "kfs_stokes",
    "kfs_sk",
    "kfs_integrator",
    "kfs_filterbank",
    "kfs_dedisp",
    "kfs_dma",
    "kfs_ctrl",
]
WRAPPERS = ("kfs_ram_sp", "kfs_ram_1r1w")
SRAM_LIMIT_BITS = 44_000_000

MACRO_TYPE_RE = re.compile(r"(?:fakeram7|fakeregfile)_(\d+)x(\d+)")
MODULE_RE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
NETLIST_KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "always",
                    "initial", "parameter", "localparam", "function", "task", "if", "else"}
STAT_ROW_RE = re.compile(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$")
CHIP_AREA_RE = re.compile(r"Chip area for (?:top )?module '\\?([^']+)':\s*([0-9.eE+-]+)")


class CheckError(Exception):
    pass


def flop_array_max():
    text = (ROOT / "rtl" / "common" / "kfs_macro_pkg.sv").read_text()
    match = re.search(r"FLOP_ARRAY_MAX\s*=\s*(\d+)", text)
    if not match:
        raise CheckError("FLOP_ARRAY_MAX not found in kfs_macro_pkg.sv")
    return int(match.group(1))


def sv_int(value):
    # slang prints sized literals such as 32'd1216
    match = re.fullmatch(r"(?:\d+'s?d)?(\d+)", str(value).strip())
    if not match:
        raise CheckError(f"unparsed parameter value {value!r}")
    return int(match.group(1))


def macro_area(name, cache={}):
    if name not in cache:
        text = (MACRO_LIBS / f"{name}.lib").read_text()
        match = re.search(r"^\s*area\s*:\s*([0-9.]+)", text, re.M)
        if not match:
            raise CheckError(f"no area in {name}.lib")
        cache[name] = float(match.group(1))
    return cache[name]


# HIERARCHY
def ram_wrappers(hierarchy_file, top):
    """RAM wrapper instances below the top, with names as the netlist spells them."""
    found = []

    def block_index(array, block):
        # Each block of a generate loop holds its genvar as a local parameter
        genvar = str(array.get("loopVariable", "")).split()[-1:]
        for member in block.get("members", []):
            if member.get("kind") == "Parameter" and [member.get("name")] == genvar:
                return sv_int(member["value"])
        raise CheckError(f"no genvar value in a block of {array.get('name')}")

    def visit(node, path):
        kind = node.get("kind")
        if kind == "Instance":
            body = node.get("body", {})
            if isinstance(body, str):
                # A body shared by identical instances is printed once and then referenced
                body = bodies[int(body.split()[0])]
            name = body.get("name")
            if name in WRAPPERS:
                params = {m["name"]: m.get("value") for m in body.get("members", [])
                          if m.get("kind") == "Parameter"}
                if "WIDTH" not in params or "DEPTH" not in params:
                    raise CheckError(f"{path}: wrapper without WIDTH or DEPTH")
                found.append((".".join(path + [node["name"]]), name, sv_int(params["WIDTH"]),
                              sv_int(params["DEPTH"])))
                return
            for member in body.get("members", []):
                visit(member, path + [node["name"]])
        elif kind == "GenerateBlockArray":
            for block in node.get("members", []):
                if block.get("kind") == "GenerateBlock" and not block.get("isUninstantiated"):
                    for member in block.get("members", []):
                        visit(member, path + [f"{node['name']}[{block_index(node, block)}]"])
        elif kind == "GenerateBlock":
            if not node.get("isUninstantiated"):
                for member in node.get("members", []):
                    visit(member, path + [node["name"]])
        elif kind == "InstanceArray":
            raise CheckError(f"{'.'.join(path)}.{node['name']}: instance arrays are not handled")

    data = json.loads(hierarchy_file.read_text())
    bodies = {}

    pending = [data]
    while pending:
        node = pending.pop()
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[node["addr"]] = node
            pending.extend(node.values())
        elif isinstance(node, list):
            pending.extend(node)
    tops = [m for m in data.get("design", {}).get("members", []) if m.get("kind") == "Instance"]
    if [t["name"] for t in tops] != [top]:
        raise CheckError(f"hierarchy top is {[t['name'] for t in tops]}, expected {top}")
    for member in tops[0]["body"]["members"]:
        visit(member, [])
    return found


# NETLIST AND AREA
def verilog_name(token):
    return token[1:] if token.startswith("\\") else token


def netlist_cells(netlist):
    """Cell type and instance name of every cell, per module of the netlist."""
    instances = {}
    module = None
    with netlist.open() as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                module = verilog_name(match.group(1))
                instances[module] = []
                continue
            if line.strip() == "endmodule":
                module = None
                continue
            match = INSTANCE_RE.match(line)
            if module is not None and match and match.group(1) not in NETLIST_KEYWORDS:
                instances[module].append((verilog_name(match.group(1)),
                                          verilog_name(match.group(2))))
    return instances


def expand(instances, top):
    """Macros with their full paths, and the number of instances of every module, below the top."""
    if top not in instances:
        raise CheckError(f"no module {top} in the netlist")
    macros = []
    uses = Counter()
    pending = [(top, "")]
    while pending:
        module, prefix = pending.pop()
        for cell_type, name in instances[module]:
            path = prefix + name
            if cell_type in instances:
                uses[cell_type] += 1
                pending.append((cell_type, path + "."))
                continue
            match = MACRO_TYPE_RE.fullmatch(cell_type)
            if match:
                macros.append((cell_type, int(match.group(1)) * int(match.group(2)), path))
    return macros, uses


def module_stats(stat_file):
    """Cells and area of each module alone, submodule instances excluded."""
    text = stat_file.read_text()
    marker = "=== design hierarchy ==="
    if marker in text:
        text = text[:text.index(marker)]
    local = {}
    module = None
    for line in text.splitlines():
        match = re.match(r"^=== (\S+) ===$", line.strip())
        if match:
            module = match.group(1).lstrip("\\")
            local[module] = [0, None]
            continue
        row = STAT_ROW_RE.match(line)
        if module and row and row.group(2) == "cells":
            local[module][0] = int(row.group(1))
        match = CHIP_AREA_RE.search(line)
        if module and match:
            local[module][1] = float(match.group(2))
    for module, (_, area) in local.items():
        if area is None:
            raise CheckError(f"no chip area for module {module} in {stat_file.name}")
    return local


def including_submodules(instances, local, module, cache):
    """Cells and area of one instance of a module, its submodules included."""
    if module not in cache:
        if module not in local:
            raise CheckError(f"module {module} of the netlist is missing from the statistics")
        cells, area = local[module]
        for cell_type, _ in instances[module]:
            if cell_type in instances:
                sub_cells, sub_area = including_submodules(instances, local, cell_type, cache)
                cells += sub_cells
                area += sub_area
        cache[module] = (cells, area)
    return cache[module]


def stat_report(stat_file, top):
    """Area, cell count and macro counts of the top, submodule instances included."""
    text = stat_file.read_text()
    # A hierarchical design has a summary over all instances after this marker
    marker = "=== design hierarchy ==="
    if marker in text:
        text = text[text.rindex(marker):]
    area = None
    cells = None
    counts = Counter()
    for line in text.splitlines():
        match = CHIP_AREA_RE.search(line)
        if match and match.group(1) == top:
            area = float(match.group(2))
        row = STAT_ROW_RE.match(line)
        if row and row.group(2) == "cells" and cells is None:
            cells = int(row.group(1))
        if row and re.match(r"(fakeram7|fakeregfile)_", row.group(2)):
            counts[row.group(2)] += int(row.group(1))
    if area is None:
        raise CheckError(f"no chip area for {top} in {stat_file.name}")
    if cells is None:
        raise CheckError(f"no cell count for {top} in {stat_file.name}")
    return area, cells, counts


def oversized_memories(work, limit_bits=4096):
    """Arrays the flow refused, grouped by source line, from its memory dump."""
    groups = Counter()
    for mem_file in (work / "results").glob("asap7/*/base/mem.json"):
        modules = json.loads(mem_file.read_text()).get("modules", {})
        for module in modules.values():
            for cell in module.get("cells", {}).values():
                if not cell.get("type", "").startswith("$mem"):
                    continue
                size = int(cell["parameters"]["SIZE"], 2)
                width = int(cell["parameters"]["WIDTH"], 2)
                if size * width > limit_bits:
                    groups[(size, width, cell.get("attributes", {}).get("src", "?"))] += 1
    return [f"{count} array(s) of {size} x {width} bits at {source}"
            for (size, width, source), count in sorted(groups.items())]


def first_errors(work):
    """The first error lines of the elaboration and flow logs, to name the cause."""
    found = []
    for log in ("slang.log", "flow.log"):
        path = work / log
        if not path.exists():
            continue
        for line in path.read_text(errors="replace").splitlines():
            if (re.search(r"(^|\s)(error|Error|ERROR)\b", line) and "TCL interpreter" not in line
                    and not line.startswith("make")) or "Largest single memory" in line:
                found.append(line.strip())
            if len(found) == 3:
                return found
    found.extend(oversized_memories(work))
    if not found and (work / "status").read_text().strip() == "124":
        found.append("stopped by the time limit")
    return found


# ONE UNIT
def unit_result(unit, limit_bits):
    work = SYNTH / unit
    result = {"unit": unit, "errors": [], "wall": None, "synthesized": False}
    status_file = work / "status"
    if not status_file.exists():
        result["errors"].append("not run")
        return result
    wall_file = work / "wall_seconds"
    if wall_file.exists():
        result["wall"] = int(wall_file.read_text())

    # Logical bits need only the elaborated hierarchy
    hierarchy = work / "hierarchy.json"
    if hierarchy.exists() and hierarchy.stat().st_size > 0:
        wrappers = ram_wrappers(hierarchy, unit)
        counted = [w for w in wrappers if w[2] * w[3] > limit_bits]
        result.update(logical_bits=sum(w[2] * w[3] for w in counted), wrappers=counted,
                      owned=Counter())

    status = int(status_file.read_text())
    if status != 0:
        result["errors"].append(f"synthesis exited with status {status}")
        result["errors"].extend(first_errors(work))
        return result
    if "logical_bits" not in result:
        result["errors"].append("no elaborated hierarchy")
        return result
    if (work / "elaborated_only").exists():
        result["elaborated_only"] = True
        result["errors"].append("elaborated only, not synthesized")
        return result

    base = f"asap7/{unit}/base"
    stat_file = work / "reports" / base / "synth_stat.txt"
    instances = netlist_cells(work / "results" / base / "1_2_yosys.v")
    macros, uses = expand(instances, unit)
    chip_area, cells, stat_counts = stat_report(stat_file, unit)
    by_type = Counter(m[0] for m in macros)
    if by_type != stat_counts:
        result["errors"].append(f"netlist macros {dict(by_type)} differ from stat {dict(stat_counts)}")

    # Modules kept through mapping, summed over their instances as the totals must be
    local = module_stats(stat_file)
    cache = {}
    top_cells, top_area = including_submodules(instances, local, unit, cache)
    if top_cells != cells or abs(top_area - chip_area) > 0.01:
        result["errors"].append(f"modules summed over their instances give {top_cells} cells and "
                                f"{top_area:.3f} um2, the totals {cells} and {chip_area:.3f}")
    result["modules"] = sorted(((uses[m], m) + cache[m] for m in uses if m in cache
                                and not MACRO_TYPE_RE.fullmatch(m)), key=lambda r: -r[3] * r[0])

    # Every macro sits under exactly one counted wrapper, every counted wrapper owns enough
    owned = result["owned"]
    for _, bits, name in macros:
        owners = [w for w in result["wrappers"] if name.startswith(w[0] + ".g_macros.")]
        if len(owners) != 1:
            result["errors"].append(f"macro {name} has {len(owners)} owning wrappers")
            continue
        owned[owners[0][0]] += bits
    for path, _, width, depth in result["wrappers"]:
        if owned[path] < width * depth:
            result["errors"].append(f"{path}: {width}x{depth} holds {owned[path]} bits of macros")

    total_macro_area = sum(macro_area(t) * n for t, n in by_type.items())
    result.update(
        synthesized=True,
        macro_bits=sum(m[1] for m in macros),
        macro_counts=by_type,
        cells=cells - sum(by_type.values()),
        cell_area=chip_area - total_macro_area,
        macro_area=total_macro_area,
    )
    return result


# REPORT
def short_macro(name):
    return name.replace("fakeram7_", "sp ").replace("fakeregfile_", "rf ")


def main():
    lines = []
    limit_bits = flop_array_max()
    results = []
    for unit in UNITS:
        try:
            results.append(unit_result(unit, limit_bits))
        except (CheckError, OSError, ValueError, KeyError) as error:
            results.append({"unit": unit, "errors": [f"report failed: {error}"], "wall": None,
                            "synthesized": False})

    header = (f"{'unit':<16}{'status':<8}{'logical bits':>14}{'macro bits':>14}{'cells':>10}"
              f"{'cell area um2':>15}{'macro area um2':>16}{'wall s':>8}  macros")
    lines.append(header)
    lines.append("-" * len(header))
    totals = Counter()
    for result in results:
        ok = result["synthesized"] and not result["errors"]
        wall = "" if result["wall"] is None else str(result["wall"])
        bits = f"{result['logical_bits']:,}" if "logical_bits" in result else "-"
        if result["synthesized"]:
            macros = ", ".join(f"{short_macro(t)} x{n}"
                               for t, n in sorted(result["macro_counts"].items()))
            lines.append(f"{result['unit']:<16}{'ok' if ok else 'FAILED':<8}{bits:>14}"
                         f"{result['macro_bits']:>14,}{result['cells']:>10,}"
                         f"{result['cell_area']:>15,.1f}"
                         f"{result['macro_area']:>16,.1f}{wall:>8}  {macros or '-'}")
            for key in ("macro_bits", "cells", "cell_area", "macro_area"):
                totals[key] += result[key]
            totals["macro_count"] += sum(result["macro_counts"].values())
        else:
            state = "elab" if result.get("elaborated_only") else "FAILED"
            lines.append(f"{result['unit']:<16}{state:<8}{bits:>14}{'-':>14}{'-':>10}{'-':>15}"
                         f"{'-':>16}{wall:>8}")
        totals["logical_bits"] += result.get("logical_bits", 0)
    lines.append("-" * len(header))
    lines.append(f"{'total':<24}{totals['logical_bits']:>14,}{totals['macro_bits']:>14,}"
                 f"{totals['cells']:>10,}"
                 f"{totals['cell_area']:>15,.1f}{totals['macro_area']:>16,.1f}{'':>8}  "
                 f"{totals['macro_count']} macros")
    lines.append("")

    failed = False
    for result in results:
        for error in result["errors"]:
            failed = True
            lines.append(f"{result['unit']}: {error}")
    if any(not r["synthesized"] for r in results):
        failed = True
        lines.append("Totals of macro bits and areas cover only the units marked ok.")
    lines.append("")

    # SRAM limit on the logical bits of every unit
    if any("logical_bits" not in r for r in results):
        failed = True
        lines.append(f"SRAM check FAILED: a unit has no elaborated hierarchy or its report "
                     f"failed, so the total against {SRAM_LIMIT_BITS:,} bits is incomplete")
    elif totals["logical_bits"] > SRAM_LIMIT_BITS:
        failed = True
        lines.append(f"SRAM check FAILED: {totals['logical_bits']:,} logical bits exceed "
                     f"{SRAM_LIMIT_BITS:,}")
    else:
        lines.append(f"SRAM check PASS: {totals['logical_bits']:,} logical bits within "
                     f"{SRAM_LIMIT_BITS:,}")

    # Per-wrapper detail
    lines.append("")
    lines.append(f"RAM wrappers over {limit_bits} bits (logical bits, macro bits, path)")
    for result in results:
        for path, kind, width, depth in result.get("wrappers", []):
            held = f"{result['owned'][path]:,}" if result["synthesized"] else "-"
            lines.append(f"  {result['unit']:<16}{kind:<14}{width:>6} x {depth:<8}"
                         f"{width * depth:>12,}{held:>12}  {path}")

    # Kept modules
    lines.append("")
    lines.append("Modules kept through mapping (instances, and per instance the cells and area "
                 "with submodules and macros)")
    for result in results:
        for uses, module, cells, area in result.get("modules", []):
            lines.append(f"  {result['unit']:<16}{uses:>6} x {cells:>9,} cells {area:>12,.1f} um2  "
                         f"{module}")

    text = "\n".join(lines) + "\n"
    print(text, end="")
    SYNTH.mkdir(parents=True, exist_ok=True)
    (SYNTH / "report.txt").write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
