#!/usr/bin/env python3
"""Admission model, case generator and checker for the delay curve unit testbench."""
import argparse
import random
import sys

ADMITTED, FILTERBANK, CHANNELS, CURVE, DIODE, DELAY, FIT, RATE = range(8)
REASON_NAMES = ["ADMITTED", "FILTERBANK", "CHANNELS", "CURVE", "DIODE", "DELAY", "FIT", "RATE"]
DELAY_MAX = 4095
START_LEAD = 2  # admit_start comes in cycle E_r + 2, the cycle after the restart mark

# Case line fields, most significant first, as tb_curve.sv reads them
CASE_FIELDS = [("fb_enable", 1), ("channel_log2", 3), ("time_sum_m1", 8), ("curve_count", 13),
               ("diode_enable", 1), ("diode_period", 16), ("diode_on", 16), ("groups", 5),
               ("widths", 4), ("k0", 24), ("dk", 16), ("abandon_at", 16), ("walk_reads", 1),
               ("load", 1)]


# MODEL
def delay(k, u):
    return (k * u + (1 << 15)) >> 16


def admission(log2_points, case, curve):
    """Reason code and the (address, word A) list of an admitted run."""
    points = 1 << log2_points
    if not (case["fb_enable"] and case["channel_log2"] >= 4):
        return FILTERBANK, []
    channels = points >> (case["channel_log2"] + 1)
    if case["curve_count"] != channels:
        return CHANNELS, []
    u = curve[:channels]
    pairs = list(zip(u[:-1], u[1:]))
    if u[-1] >= u[0]:
        monotonic = all(b >= a for a, b in pairs)
    else:
        monotonic = all(b <= a for a, b in pairs)
    if not monotonic:
        return CURVE, []
    if (case["diode_enable"] and case["diode_period"] > 0
            and 0 < case["diode_on"] < case["diode_period"]):
        return DIODE, []

    groups = case["groups"]
    trials = 16 * groups
    widths = case["widths"]
    largest, least = [], []
    for d in range(trials):
        k = case["k0"] + d * case["dk"]
        delays = [delay(k, x) for x in u]
        largest.append(max(delays))
        least.append(min(delays))
    if max(largest) > DELAY_MAX:
        return DELAY, []

    store = -(-channels // 25)
    extra = max((1 << (widths - 1)) + 1, 8)
    ring_words = [-(-(largest[d] - least[d] + extra) // 8) for d in range(trials)]
    if 2 * store + 2 * trials + sum(ring_words) > 15 * points // 256:
        return FIT, []

    updates = [(largest[d] - least[d]) // 8 + 2 for d in range(trials)]
    work = (groups * (channels + 32) + sum(2 * n + widths + 5 for n in updates)
            + (groups + 1) * store + 64)
    spectra = case["time_sum_m1"] + 1
    if 16 * (work + 2) > 15 * (spectra * points // 8 - 14):
        return RATE, []

    region = points // 256
    base = region + 2 * store + 2 * trials
    words = []
    for d in range(trials):
        word = base | (ring_words[d] << 13) | (largest[d] << 36) | (least[d] << 48)
        words.append((region + 2 * store + 2 * d, word))
        base += ring_words[d]
    return ADMITTED, words


def sums(log2_points, case, curve):
    """Fit sum, its limit, X and the largest X that the rate admits, for case selection."""
    points = 1 << log2_points
    channels = points >> (case["channel_log2"] + 1)
    u = curve[:channels]
    trials = 16 * case["groups"]
    store = -(-channels // 25)
    extra = max((1 << (case["widths"] - 1)) + 1, 8)
    fit = 2 * store + 2 * trials
    work = case["groups"] * (channels + 32) + (case["groups"] + 1) * store + 64
    for d in range(trials):
        k = case["k0"] + d * case["dk"]
        span = abs(delay(k, u[-1]) - delay(k, u[0]))
        fit += -(-(span + extra) // 8)
        work += 2 * (span // 8 + 2) + case["widths"] + 5
    budget = 15 * ((case["time_sum_m1"] + 1) * points // 8 - 14)
    return fit, 15 * points // 256, work, budget // 16 - 2


# CURVES
def linear(channels, first, last, size):
    curve = [first + (last - first) * o // (channels - 1) for o in range(channels)]
    return curve + [0] * (size - channels)


def sky(channels, first, last, size, inverted=False):
    # f^-2 shape over a band from 1 to 2, scaled to the given ends
    shape = [1.0 / (1.0 + o / channels) ** 2 for o in range(channels)]
    top, bottom = shape[0], shape[-1]
    curve = [round(last + (first - last) * (s - bottom) / (top - bottom)) for s in shape]
    if inverted:
        curve.reverse()
    return curve + [0] * (size - channels)


# CASES
def base_case(**fields):
    case = {name: 0 for name, _ in CASE_FIELDS}
    case.update(fb_enable=1, channel_log2=4, time_sum_m1=255, groups=1, widths=3, dk=1, load=1)
    case.update(fields)
    return case


def boundary_cases(log2_points, size):
    points = 1 << log2_points
    channels = points // 32
    cases = []

    def add(case, curve, label):
        case = dict(case, curve_count=case.get("curve_count") or channels)
        cases.append((label, case, curve))

    rising = linear(channels, 0, 65535, size)
    falling = linear(channels, 65535, 0, size)
    flat = linear(channels, 300, 300, size)

    # FILTERBANK and CHANNELS
    add(base_case(fb_enable=0), rising, "filterbank off")
    add(base_case(channel_log2=3), rising, "filterbank c 3")
    for c in (4, 5, 6):
        v = points >> (c + 1)
        add(base_case(channel_log2=c, curve_count=v, dk=0), linear(v, 0, 65535, size),
            f"channels c {c}")
        add(base_case(channel_log2=c, curve_count=v + 1, dk=0), rising, f"channels c {c} count V+1")
        add(base_case(channel_log2=c, curve_count=v - 1, dk=0), rising, f"channels c {c} count V-1")

    # CURVE, one entry out of order by one step
    for position in (1, 2, channels // 2, channels // 2 + 1, channels - 1):
        dip = list(rising)
        dip[position] = dip[position - 1] - 1 if dip[position - 1] > 0 else 0
        if dip[position] >= dip[position - 1]:
            dip[position - 1] += 2
        add(base_case(dk=0), dip, f"curve rise broken at {position}")
        bump = list(falling)
        if bump[position - 1] == 65535:
            bump[position - 1] = 65533
        bump[position] = bump[position - 1] + 1
        add(base_case(dk=0), bump, f"curve fall broken at {position}")
    steps = [o // 3 for o in range(channels)] + [0] * (size - channels)
    add(base_case(dk=0), steps, "curve equal runs")
    add(base_case(dk=0), flat, "curve flat")
    ends = list(flat)
    ends[channels - 1] = 299
    add(base_case(dk=0), ends, "curve flat with a lower last entry")
    ends = list(flat)
    ends[channels // 2] = 301
    add(base_case(dk=0), ends, "curve flat with one raised entry")

    # DIODE
    for enable, period, on, label in ((1, 10, 5, "switching"), (1, 10, 1, "on 1"),
                                      (1, 10, 9, "on period-1"), (1, 10, 0, "always off"),
                                      (1, 10, 10, "always on"), (1, 10, 11, "on above period"),
                                      (1, 0, 5, "period 0"), (0, 10, 5, "disabled")):
        add(base_case(dk=0, diode_enable=enable, diode_period=period, diode_on=on), rising,
            f"diode {label}")

    # DELAY at 4,095 and 4,096 in the last trial, from either curve end
    for curve, label in ((rising, "rising"), (falling, "falling")):
        add(base_case(k0=4095 - 15, dk=1), curve, f"delay 4095 {label}")
        add(base_case(k0=4096 - 15, dk=1), curve, f"delay 4096 {label}")
    add(base_case(k0=(1 << 24) - 1, dk=65535, groups=16), rising, "delay largest scales")

    # Rounding half up: k.u + 2^15 on a multiple of 2^16
    add(base_case(k0=32767, dk=1, widths=1, channel_log2=4), linear(channels, 0, 1, size),
        "delay rounding")

    # FIT and RATE just in and just out. The grid runs over the curve's range
    # and the settings, and the model's sums pick the cases that meet each
    # limit exactly or miss it by the smallest step.
    fit_found = {}
    rate_found = {}
    for c in (4, 5, 6):
        v = points >> (c + 1)
        for groups in (1, 2, 3):
            for widths in (1, 3, 4, 6, 8):
                for top in range(0, 65536, 1024):
                    curve = linear(v, 0, top, size) if top % 2048 else linear(v, top, 0, size)
                    for dk in (1, 3, 8, 24):
                        case = base_case(channel_log2=c, curve_count=v, widths=widths,
                                         groups=groups, dk=dk)
                        fit, limit, work, _ = sums(log2_points, case, curve)
                        if fit - limit in (0, 1):
                            fit_found.setdefault((fit - limit, widths), (case, curve))
                        if fit > limit:
                            continue
                        for s in range(1, 65):
                            work_max = 15 * (s * points // 8 - 14) // 16 - 2
                            if work - work_max in (-1, 0, 1, 2):
                                rate_found.setdefault((work - work_max, c),
                                                      (dict(case, time_sum_m1=s - 1), curve))
    for (step, widths), (case, curve) in sorted(fit_found.items()):
        add(case, curve, f"fit {'just out' if step else 'at the limit'} W {widths}")
    for (step, c), (case, curve) in sorted(rate_found.items()):
        add(case, curve, f"rate X - X_max = {step}, c {c}, S {case['time_sum_m1'] + 1}")
    add(base_case(time_sum_m1=0, dk=0), rising, "rate at S 1")

    # Reasons in order: each case fails the named check and every later one
    add(base_case(curve_count=channels + 1, diode_enable=1, diode_period=4, diode_on=2,
                  k0=1 << 20, time_sum_m1=0), falling[:1] + rising[1:], "order channels first")
    add(base_case(diode_enable=1, diode_period=4, diode_on=2, k0=1 << 20, time_sum_m1=0),
        falling[:1] + rising[1:], "order curve before diode")
    add(base_case(diode_enable=1, diode_period=4, diode_on=2, k0=1 << 20, time_sum_m1=0), rising,
        "order diode before delay")
    add(base_case(k0=1 << 20, time_sum_m1=0, groups=16), rising, "order delay before fit")
    add(base_case(k0=0, dk=10, time_sum_m1=0, groups=16), rising, "order fit before rate")
    return cases


def random_cases(log2_points, size, rng, count):
    points = 1 << log2_points
    cases = []
    while len(cases) < count:
        c = rng.choice((4, 4, 5, 6))
        channels = points >> (c + 1)
        first, last = sorted(rng.sample(range(0, 65536), 2))
        kind = rng.randrange(4)
        if kind == 0:
            curve = linear(channels, first, last, size)
        elif kind == 1:
            curve = linear(channels, last, first, size)
        elif kind == 2:
            curve = sky(channels, last, first, size, inverted=rng.random() < 0.5)
        else:
            curve = sorted(rng.randrange(first, last + 1) for _ in range(channels))
            if rng.random() < 0.5:
                curve.reverse()
            curve += [0] * (size - channels)
        case = base_case(channel_log2=c, curve_count=channels, time_sum_m1=rng.randrange(256),
                         groups=rng.choice((1, 1, 1, 2, 3, 16)), widths=rng.randrange(1, 9),
                         k0=rng.choice((0, rng.randrange(1 << 12), rng.randrange(1 << 24))),
                         dk=rng.choice((0, rng.randrange(1, 64), rng.randrange(1 << 16))))
        # Keep most cases near admission, so that word A is checked often
        fit, limit, _, _ = sums(log2_points, case, curve)
        reason = admission(log2_points, case, curve)[0]
        if (fit > limit or reason == DELAY) and rng.random() < 0.8:
            continue
        cases.append((f"random {len(cases)}", case, curve))
    return cases


def generate(args):
    rng = random.Random(args.seed)
    size = (1 << args.log2_points) // 32
    cases = boundary_cases(args.log2_points, size)
    cases += random_cases(args.log2_points, size, rng, args.random)

    # A few runs are abandoned in the scan, the first pass or the writes, and
    # a walk-read phase follows every tenth case.
    for index in range(2, len(cases), 6):
        label, case, curve = cases[index]
        channels = (1 << args.log2_points) >> (case["channel_log2"] + 1)
        span = channels + 32 * case["groups"] + 60
        case = dict(case, abandon_at=rng.randrange(2, span))
        cases.append((label + ", abandoned", case, curve))
    # Abandons that fall among the writes of word A
    admitted = [c for c in cases if admission(args.log2_points, c[1], c[2])[0] == ADMITTED
                and not c[1]["abandon_at"]]
    for label, case, curve in admitted[:3] + admitted[-3:]:
        channels = (1 << args.log2_points) >> (case["channel_log2"] + 1)
        trials = 16 * case["groups"]
        case = dict(case, abandon_at=max(channels, trials) + 16 + trials // 2)
        cases.append((label + ", abandoned among the writes", case, curve))
    previous = None
    for index, (label, case, curve) in enumerate(cases):
        case["walk_reads"] = 1 if index % 10 == 9 else 0
        case["load"] = 0 if curve == previous else 1
        previous = curve

    with open(args.cases, "w") as out:
        for _, case, _ in cases:
            word = 0
            for name, width in CASE_FIELDS:
                assert 0 <= case[name] < (1 << width), (name, case[name])
                word = (word << width) | case[name]
            out.write(f"{word:x}\n")
    with open(args.curves, "w") as out:
        for _, _, curve in cases:
            assert len(curve) == size
            for entry in curve:
                out.write(f"{entry:04x}\n")
    with open(args.expected, "w") as out:
        for index, (label, case, curve) in enumerate(cases):
            reason, words = admission(args.log2_points, case, curve)
            channels = (1 << args.log2_points) >> (min(case["channel_log2"], 6) + 1)
            store = -(-channels // 25)
            region = (1 << args.log2_points) // 256
            falling = int(curve[channels - 1] < curve[0]) if channels <= size else 0
            out.write(f"{index} {reason} {case['abandon_at']} {channels} {store} "
                      f"{region + 2 * store} {falling} {label}\n")
            for address, word in words:
                out.write(f"  {address} {word:x}\n")
    print(len(cases))


# CHECK
def read_expected(path):
    cases = []
    with open(path) as text:
        for line in text:
            if line.startswith("  "):
                address, word = line.split()
                cases[-1]["words"].append((int(address), int(word, 16)))
            else:
                index, reason, abandon, *layout, label = line.rstrip("\n").split(" ", 7)
                cases.append({"reason": int(reason), "abandon": int(abandon), "label": label,
                              "layout": [int(x) for x in layout], "words": []})
    return cases


def check(args):
    points = 1 << args.log2_points
    expected = read_expected(args.expected)
    seen = [{"verdicts": [], "writes": [], "ready": [], "cases": None} for _ in expected]
    settings = {}
    ended = set()
    with open(args.output) as text:
        for line in text:
            field = line.split()
            if not field:
                continue
            kind, index = field[0], int(field[1]) if len(field) > 1 else None
            if kind == "S":
                settings[index] = [int(x) for x in field[2:]]
            elif kind == "V":
                seen[index]["verdicts"].append((int(field[2]), int(field[3])))
                seen[index]["layout"] = [int(x) for x in field[4:8]]
            elif kind == "W":
                seen[index]["writes"].append((int(field[2]), int(field[3], 16), int(field[4])))
            elif kind == "R":
                seen[index]["ready"].append(int(field[2]))
            elif kind == "X":
                ended.add(index)

    failures = 0
    reasons = [0] * 8
    for index, case in enumerate(expected):
        got = seen[index]
        problems = []
        if index not in ended:
            problems.append("case did not run")
        channel_log2, groups = settings.get(index, [4, 1])
        channels = points >> (min(channel_log2, 6) + 1)
        trials = 16 * groups
        verdict_bound = channels + trials + 32
        write_bound = channels + 2 * trials + 64
        if case["abandon"]:
            # Nothing is decided or written from the abandon cycle on
            late = [v for v in got["verdicts"] if v[1] >= case["abandon"]]
            late += [w for w in got["writes"] if w[2] >= case["abandon"]]
            if late:
                problems.append(f"activity after the abandon in cycle {case['abandon']}: {late}")
            writes = [(a, w) for a, w, _ in got["writes"]]
            if writes != case["words"][:len(writes)]:
                problems.append("state writes before the abandon differ from word A")
            if any(r >= case["abandon"] for r in got["ready"]):
                problems.append("state ready after the abandon")
            if got["ready"] and len(writes) != len(case["words"]):
                problems.append("state ready before every word A was written")
            if got["verdicts"] and got["verdicts"][0][0] != case["reason"]:
                problems.append(f"reason {got['verdicts'][0][0]}, expected {case['reason']}")
        else:
            if len(got["verdicts"]) != 1:
                problems.append(f"{len(got['verdicts'])} verdicts")
            else:
                reason, cycle = got["verdicts"][0]
                reasons[reason] += 1
                if reason != case["reason"]:
                    problems.append(f"reason {REASON_NAMES[reason]}, expected "
                                    f"{REASON_NAMES[case['reason']]}")
                if cycle + START_LEAD > verdict_bound:
                    problems.append(f"verdict in E_r+{cycle + START_LEAD}, bound {verdict_bound}")
                writes = [(a, w) for a, w, _ in got["writes"]]
                if writes != case["words"]:
                    problems.append(f"{len(writes)} state writes, expected {len(case['words'])}")
                    for (a, w), (ea, ew) in zip(writes, case["words"]):
                        if (a, w) != (ea, ew):
                            problems.append(f"first difference: {a} {w:x}, expected {ea} {ew:x}")
                            break
                if reason != FILTERBANK and got["layout"] != case["layout"]:
                    problems.append(f"V, Q, R_0 + 2Q and decreasing {got['layout']}, "
                                    f"expected {case['layout']}")
                if any(c <= cycle for _, _, c in got["writes"]):
                    problems.append("state write before the verdict")
                if case["words"]:
                    last = got["writes"][-1][2] if got["writes"] else 0
                    if last + START_LEAD > write_bound:
                        problems.append(f"last write in E_r+{last + START_LEAD}, "
                                        f"bound {write_bound}")
                    if got["ready"] != [last + 1]:
                        problems.append(f"ready {got['ready']}, expected the cycle after {last}")
                elif got["ready"]:
                    problems.append("state ready without an admission")
        if problems:
            failures += 1
            print(f"FAIL case {index} ({case['label']}): " + "; ".join(problems))
    print("verdicts: " + ", ".join(f"{REASON_NAMES[r]} {n}" for r, n in enumerate(reasons)))
    for reason in range(8):
        if reasons[reason] == 0:
            print(f"FAIL no case reaches {REASON_NAMES[reason]}")
            failures += 1
    if failures:
        print(f"FAIL curve LOG2_POINTS={args.log2_points}: {failures} cases")
        return 1
    print(f"PASS curve LOG2_POINTS={args.log2_points}: {len(expected)} cases")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("generate")
    gen.add_argument("--log2-points", type=int, required=True)
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--random", type=int, default=40)
    gen.add_argument("--cases", required=True)
    gen.add_argument("--curves", required=True)
    gen.add_argument("--expected", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--log2-points", type=int, required=True)
    chk.add_argument("--expected", required=True)
    chk.add_argument("--output", required=True)
    args = parser.parse_args()
    if args.command == "generate":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
