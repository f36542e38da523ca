#!/usr/bin/env python3
import argparse
import math
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TIMING = ROOT / "build" / "timing"
TOP = ROOT / "rtl" / "top" / "kfs_top.sv"

# Every unit run holds back this setup margin and gives each neighbour this
# share of the cycle at a port, in picoseconds, as syn/timing_unit.sdc does.
PERIOD_PS = 2604.0
MARGIN_PS = 0.20 * PERIOD_PS
PORT_BUDGET_PS = 0.30 * PERIOD_PS
LINK_PS = PERIOD_PS - MARGIN_PS - 2 * PORT_BUDGET_PS

# Gates of the top level between two units, per level of four-input gates
GATE_PS = 25.0

# Paths the search may follow before it gives up. Bounds for kfs_ctrl and
# the units around it join nearly every port to every other, and the paths
# then grow past counting.
SEARCH_STEPS = 1_000_000

# Instances whose ports are not timed, with the reason
UNTIMED = {"kfs_rst_sync": "reset synchronizer, the reset net is a false path before placement"}


class CheckError(Exception):
    pass


# TOP LEVEL CONNECTIONS
def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def top_connections():
    """Instances with their port to net map, and the nets formed by assigns."""
    text = strip_comments(TOP.read_text())
    body = text[text.index(");", text.index("module kfs_top")):]
    instances = {}
    pattern = re.compile(r"\b(kfs_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+)\s*\((.*?)\);", re.S)
    for module, name, ports in pattern.findall(body):
        connections = {}
        for port, net in re.findall(r"\.(\w+)\s*\(([^()]*)\)", ports):
            net = net.strip()
            if not re.fullmatch(r"\w+", net):
                raise CheckError(f"{name}.{port} is connected to an expression: {net}")
            connections[port] = net
        instances[name] = (module, connections)
    if not instances:
        raise CheckError(f"no unit instances found in {TOP}")

    assigns = {}
    for net, expression in re.findall(r"\bassign\s+(\w+)\s*=\s*(.*?);", body, re.S):
        expression = re.sub(r"\d*'[sS]?[bodhBODH][0-9a-fA-FxXzZ_]+|'[01xzXZ]", "", expression)
        terms = re.findall(r"\b([a-z_]\w*)(?:\.\w+)*", expression)
        if not terms:
            continue
        levels = math.ceil(math.log(max(len(terms), 2), 4))
        assigns[net] = (sorted(set(terms)), levels)
    return instances, assigns


# PORT SLACKS OF ONE UNIT
def read_slack(value):
    return None if value == "none" else float(value)


def unit_ports(module):
    path = TIMING / module / "port_slack.txt"
    if not path.exists():
        return None
    inputs, outputs, through = {}, {}, {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] == "worst":
            continue
        if fields[0] == "input" and len(fields) == 3:
            inputs[fields[1]] = read_slack(fields[2])
        elif fields[0] == "output" and len(fields) == 3:
            outputs[fields[1]] = read_slack(fields[2])
        elif fields[0] == "through" and len(fields) == 4:
            through.setdefault(fields[1], {})[fields[2]] = float(fields[3])
        else:
            raise CheckError(f"{path}: line not understood: {line}")
    if not inputs and not outputs:
        raise CheckError(f"{path}: no per-port figures, rerun syn/timing_unit.sh {module}")
    return inputs, outputs, through


def bound_ports(module, input_slack, output_slack):
    """Figures of a unit not timed here, from its worst input and output slack.

    Every port gets the worst slack of its side, and every input is taken to
    reach every output at the larger of the two, which no such path can beat
    because both worst figures include the paths through the unit. A path
    through a unit has at most LINK_PS of slack, at no delay, so a unit whose
    larger figure reaches that has no such path and gets none.
    """
    matches = list(ROOT.glob(f"rtl/*/{module}.sv"))
    if len(matches) != 1:
        raise CheckError(f"source of {module} not found")
    text = strip_comments(matches[0].read_text())
    header = text[text.index(f"module {module}"):]
    header = header[:header.index(");")]
    header = header[header.rfind(") (") + 1 if ") (" in header else 0:]
    inputs, outputs = {}, {}
    for direction, declaration in re.findall(r"\b(input|output)\b([^,]*)", header):
        name = re.findall(r"\w+", re.sub(r"\[[^\]]*\]", "", declaration))[-1]
        if name == "clk":
            continue
        if name == "rst_n":
            inputs[name] = None
            continue
        (inputs if direction == "input" else outputs)[name] = input_slack if direction == "input" else output_slack
    if not inputs or not outputs:
        raise CheckError(f"ports of {module} not found")
    through = {}
    if max(input_slack, output_slack) < LINK_PS:
        through = {name: {out: max(input_slack, output_slack) for out in outputs}
                   for name, slack in inputs.items() if slack is not None}
    return inputs, outputs, through


# LINKS
def build_links(instances, assigns, ports):
    """Each link joins an output of one unit to an input of another, with its gate levels."""
    drivers = {}
    readers = {}
    untimed_nets = {}
    for name, (module, connections) in instances.items():
        if module in UNTIMED:
            continue
        if ports[name] is None:
            for port, net in connections.items():
                if port not in ("clk", "rst_n"):
                    untimed_nets.setdefault(net, []).append(name)
            continue
        inputs, outputs, _ = ports[name]
        for port, net in connections.items():
            if port == "clk":
                continue
            if port in outputs:
                drivers.setdefault(net, []).append((name, port))
            elif port in inputs:
                readers.setdefault(net, []).append((name, port))
            else:
                raise CheckError(f"{name}.{port} has no figure in the timing run of {module}")

    links = []
    for net, net_readers in readers.items():
        sources = [(net, 0)]
        if net in assigns:
            operands, levels = assigns[net]
            sources = [(operand, levels) for operand in operands]
        for source, levels in sources:
            for sender in drivers.get(source, []):
                for receiver in net_readers:
                    if sender[0] != receiver[0] or levels:
                        links.append((sender, receiver, levels, source if levels else net))

    # Nets that touch a unit without figures and another unit cannot be checked
    unchecked = []
    for net, units in sorted(untimed_nets.items()):
        sources = [net] + (assigns[net][0] if net in assigns else [])
        sources += [target for target, (operands, _) in assigns.items() if net in operands]
        others = set()
        for source in sources:
            others.update(unit for unit, _ in drivers.get(source, []) + readers.get(source, []))
            others.update(untimed_nets.get(source, []))
        others.difference_update(units)
        if others:
            unchecked.append((net, sorted(set(units)), sorted(others)))
    return links, unchecked


def main():
    parser = argparse.ArgumentParser(description="check of the paths between the units of kfs_top")
    parser.add_argument("--bound", action="append", default=[], metavar="UNIT=INPUT,OUTPUT",
                        help="worst input and output slack of a unit without a timing run here")
    args = parser.parse_args()
    bounds = {}
    for text in args.bound:
        unit, _, figures = text.partition("=")
        bounds[unit] = tuple(float(value) for value in figures.split(","))

    instances, assigns = top_connections()
    ports = {}
    bounded = set()
    missing = []
    for name, (module, _) in instances.items():
        if module in UNTIMED:
            continue
        figures = unit_ports(module)
        if figures is None and module in bounds:
            print(f"links: {module} figures are bounds from its worst input and output slack")
            figures = bound_ports(module, *bounds[module])
            bounded.add(name)
        if figures is None:
            missing.append(module)
        ports[name] = figures
    links, unchecked = build_links(instances, assigns, ports)
    unchecked_nets = {net for net, _, _ in unchecked}
    outgoing = {}
    for sender, receiver, levels, net in links:
        outgoing.setdefault(sender, []).append((receiver, levels, net))

    # PATH SEARCH
    # Worst margin of a path that enters a unit at an input port, counted from
    # that port. It ends at a register or a pin of kfs_top, or with leave only
    # after it has left the unit again through a link. Each link crossed costs
    # one link budget and its gates. A path is cut where it comes back to a
    # port it has passed, because that would be a combinational loop, which
    # elaboration rules out. So every real path is still followed, and the
    # pass-throughs that a bound assumes cannot go round for ever.
    steps = 0

    def worst_from(unit, port, visited, leave):
        nonlocal steps
        steps += 1
        if steps > SEARCH_STEPS:
            raise CheckError(f"path search stopped after {SEARCH_STEPS} steps, time more units than the bounds allow")
        inputs, _, through = ports[unit]
        mark = " (bound)" if unit in bounded else ""
        best = (math.inf, [f"{unit}.{port} unconstrained"])
        if not leave and inputs.get(port) is not None:
            best = (inputs[port], [f"{unit}.{port} to a register{mark}"])
        for output, slack in through.get(port, {}).items():
            if (unit, output) in visited:
                continue
            step = f"{unit}.{port} through to {unit}.{output}{mark}"
            onward = outgoing.get((unit, output), [])
            if not onward and not leave and instances[unit][1].get(output) not in unchecked_nets:
                if slack < best[0]:
                    best = (slack, [f"{step} at the top level"])
            for receiver, levels, _ in onward:
                if receiver in visited:
                    continue
                tail, path = worst_from(*receiver, visited | {(unit, output), receiver}, False)
                total = slack - LINK_PS - levels * GATE_PS + tail
                if total < best[0]:
                    best = (total, [step] + path)
        return best

    receivers = {receiver for _, receiver, _, _ in links}
    rows = []
    multi = []
    untimed_links = 0
    for sender, receiver, levels, net in sorted(links):
        unit, port = sender
        _, outputs, through = ports[unit]
        mark = " (bound)" if unit in bounded else ""
        starts = []
        if outputs.get(port) is not None:
            starts.append((outputs[port], f"register to {unit}.{port}{mark}"))
        for source, ends in through.items():
            if port in ends and (unit, source) not in receivers:
                starts.append((ends[port], f"{unit}.{source} through to {unit}.{port}{mark}"))
        tail, path = worst_from(*receiver, {sender, receiver}, False)
        if not starts or math.isinf(tail):
            untimed_links += 1
            continue
        start_slack, start_text = min(starts)
        rows.append((start_slack - LINK_PS - levels * GATE_PS + tail, f"{unit}.{port}",
                     f"{receiver[0]}.{receiver[1]}", levels, " / ".join([start_text] + path)))
        tail, path = worst_from(*receiver, {sender, receiver}, True)
        if not math.isinf(tail):
            multi.append((start_slack - LINK_PS - levels * GATE_PS + tail, " / ".join([start_text] + path)))

    # REPORT
    # A negative margin on a path that takes any figure from a bound is not
    # proven either way, and it fails the check like any other.
    report = TIMING / "links.txt"
    lines = [f"{'margin_ps':>10}  {'from':<44} {'to':<44} gates  worst path"]
    failed = unproven = 0
    for margin, start, end, levels, text in sorted(rows):
        verdict = ""
        if margin < 0 and "(bound)" in text:
            unproven += 1
            verdict = "  NOT PROVEN, bound figures"
        elif margin < 0:
            failed += 1
            verdict = "  FAIL"
        lines.append(f"{margin:10.1f}  {start:<44} {end:<44} {levels:5d}  {text}{verdict}")
    if multi:
        margin, text = min(multi)
        lines.append(f"worst path over two or more links: {margin:.1f} ps, {text}")
    for net, units, others in unchecked:
        lines.append(f"{'none':>10}  net {net} between {', '.join(units)} (not timed) and {', '.join(others)}")
    print("\n".join(lines))
    report.write_text("\n".join(lines) + "\n")
    for module in sorted(set(missing)):
        print(f"links: {module} has no port slacks, run syn/timing_unit.sh {module}")
    if not rows:
        print("links: FAIL, no link found")
        return 1
    status = 1 if failed or unproven or unchecked or missing or untimed_links else 0
    print(f"links: {len(rows)} links checked, worst margin {min(rows)[0]:.1f} ps, "
          f"{failed} failed, {unproven} not proven on bound figures, "
          f"{untimed_links} links without a timed path, "
          f"{len(unchecked)} nets not checked, {'FAIL' if status else 'pass'}")
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CheckError as error:
        print(f"links: FAIL, {error}")
        sys.exit(1)
