#!/usr/bin/env python3
"""Scenarios and brute-force expectations for the dedispersion walk unit test.

Everything here follows the Transient search note: trial grid, delays, ring
layout, region map and the rate formula. The expected bins are summed
directly from the dispersed-series definition, not by accumulation.
"""
import argparse
import math
import sys

import numpy as np

BIN_W = 25
BIN_MASK = (1 << BIN_W) - 1
BINS_PER_WORD = 8
VALUES_PER_WORD = 25
WORD_HEX = 50  # 200 bits

# Test cases: size, filterbank c and S, search settings, curve shape, runs.
CASES = {
    # Heaviest configuration of the Sizes table at LOG2_POINTS 12
    "increasing": dict(log2_points=12, c=4, s=2, groups=1, widths=7, k0=0, dk=3,
                       curve="linear", decreasing=False, umin=0, umax=65535, records=[130]),
    # Decreasing f^-2 curve with its smallest u above 0, so m_d > 0 everywhere
    "decreasing": dict(log2_points=12, c=5, s=2, groups=2, widths=3, k0=4, dk=1,
                       curve="sky", decreasing=True, umin=12000, umax=60000, records=[90]),
    # One-word and two-word rings at W = 1, wrapping every 8 or 16 samples
    "small_rings": dict(log2_points=12, c=6, s=1, groups=1, widths=1, k0=0, dk=1,
                        curve="steps", decreasing=False, umin=0, umax=65535, records=[70]),
    # Steep curve on few channels: every lane leaves a word on most steps
    "steep": dict(log2_points=12, c=6, s=2, groups=1, widths=2, k0=0, dk=7,
                  curve="sky", decreasing=False, umin=0, umax=65535, records=[60]),
    # Heaviest configuration of the Sizes table at LOG2_POINTS 13
    "wide": dict(log2_points=13, c=4, s=2, groups=1, widths=8, k0=0, dk=10,
                 curve="linear", decreasing=False, umin=0, umax=65535, records=[200]),
    # Three groups, the boxcar of one group beside the walk of the next
    "groups": dict(log2_points=13, c=4, s=2, groups=3, widths=4, k0=0, dk=1,
                   curve="sky", decreasing=True, umin=0, umax=65535, records=[50]),
    # The same with a reset in place of the run end, and a client request in
    # the first cycle after the reset
    "reset_walk": dict(log2_points=13, c=4, s=2, groups=3, widths=4, k0=0, dk=1,
                       curve="sky", decreasing=True, umin=0, umax=65535,
                       records=[12, 20], commit_record=9, commit_offset=710, restart_gap=314,
                       reset_break=1),
    # A commit right after a close at V = 8: the closed record's only two
    # beats, record_start included, arrive after the restart mark
    "commit_tiny": dict(log2_points=10, c=6, s=4, groups=1, widths=3, k0=0, dk=0,
                        curve="linear", decreasing=False, umin=0, umax=65535,
                        records=[8, 12], commit_record=5, commit_offset=0),
    # Reference configuration of the note at full size (not in the default sizes)
    "reference": dict(log2_points=17, c=4, s=2, groups=4, widths=8, k0=0, dk=13,
                      curve="linear", decreasing=False, umin=0, umax=65535, records=[6]),
    # Smallest V (Q = 1) with every delay 0
    "tiny": dict(log2_points=10, c=6, s=4, groups=1, widths=3, k0=0, dk=0,
                 curve="linear", decreasing=False, umin=0, umax=65535, records=[20]),
    # A broken frame ends the run in the middle of a group, and a start
    # begins a second run at the next spectrum boundary
    "break_walk": dict(log2_points=13, c=4, s=2, groups=3, widths=4, k0=0, dk=1,
                       curve="sky", decreasing=True, umin=0, umax=65535,
                       records=[12, 20], commit_record=9, commit_offset=710, restart_gap=314),
    # A commit right after a record closes at S = 1: that record's last beats
    # arrive after the restart mark and must not reach the new run
    "commit_close": dict(log2_points=12, c=6, s=1, groups=1, widths=2, k0=10, dk=2,
                         curve="sky", decreasing=True, umin=2000, umax=65535,
                         records=[10, 30], commit_record=7, commit_offset=0),
}


class Layout:
    """Trial grid, delays and the region map of one configuration."""

    def __init__(self, case, curve):
        self.log2_points = case["log2_points"]
        self.points = 1 << self.log2_points
        self.c = case["c"]
        self.s = case["s"]
        self.channels = self.points >> (self.c + 1)
        self.groups = case["groups"]
        self.trials = 16 * self.groups
        self.widths = case["widths"]
        self.region_start = self.points // 256
        self.words = self.points // 16
        self.value_words = math.ceil(self.channels / VALUES_PER_WORD)
        self.curve = curve
        extra = max((1 << (self.widths - 1)) + 1, 8)
        self.scale = [case["k0"] + d * case["dk"] for d in range(self.trials)]
        self.delay = [[(k * int(u) + (1 << 15)) >> 16 for u in curve] for k in self.scale]
        self.big = [max(row[0], row[-1]) for row in self.delay]
        self.small = [min(row[0], row[-1]) for row in self.delay]
        self.ring = [8 * math.ceil((self.big[d] - self.small[d] + extra) / 8) for d in range(self.trials)]
        self.state_start = self.region_start + 2 * self.value_words
        self.base = []
        address = self.state_start + 2 * self.trials
        for d in range(self.trials):
            self.base.append(address)
            address += self.ring[d] // 8
        self.region_end = address

    def checks(self):
        problems = []
        if any(b > 4095 for b in self.big):
            problems.append("DELAY")
        if self.region_end > self.words:
            problems.append("FIT")
        if 16 * (self.rate_x() + 2) > 15 * (self.s * self.points // 8 - 14):
            problems.append("RATE")
        return problems

    def rmw_bound(self, d):
        return (self.big[d] - self.small[d]) // 8 + 2

    def rate_x(self):
        per_trial = sum(2 * self.rmw_bound(d) + self.widths + 5 for d in range(self.trials))
        return (self.groups * (self.channels + 32) + per_trial
                + (self.groups + 1) * self.value_words + 64)

    def state_word(self, d, pointer):
        return (self.base[d] | (self.ring[d] // 8) << 13 | pointer << 23
                | self.big[d] << 36 | self.small[d] << 48)


def make_curve(case, rng, channels):
    shape = case["curve"]
    umin, umax = case["umin"], case["umax"]
    position = np.arange(channels) / max(channels - 1, 1)
    if shape == "linear":
        ramp = position
    elif shape == "sky":
        # f^-2 - f_top^-2 over a band from 1.0 to 1.5 in sky frequency
        frequency = 1.5 - 0.5 * position
        ramp = (frequency ** -2 - 1.5 ** -2) / (1.0 ** -2 - 1.5 ** -2)
    else:
        # Flat stretches and jumps
        steps = np.sort(rng.integers(0, 7, channels))
        ramp = steps / 6.0
    curve = np.round(umin + (umax - umin) * ramp).astype(np.int64)
    curve = np.maximum.accumulate(curve)
    if case["decreasing"]:
        curve = curve[::-1]
    return [int(u) for u in curve]


def write_hex(path, words, digits):
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"{word:0{digits}x}\n")


def generate(args):
    case = CASES[args.case]
    rng = np.random.default_rng(args.seed)
    channels = (1 << case["log2_points"]) >> (case["c"] + 1)
    curve = make_curve(case, rng, channels)
    layout = Layout(case, curve)
    problems = layout.checks()
    if problems:
        sys.exit(f"case {args.case} would be refused: {' '.join(problems)}")

    runs = case["records"]
    # Values: one more record than walked in every run, because the next
    # record's beats arrive during each walk.
    values = rng.integers(0, 256, size=(len(runs), max(runs) + 1, channels))
    values[:, :, rng.integers(0, channels, 3)] = 0
    ram = [int.from_bytes(rng.bytes(25), "little") for _ in range(layout.words)]
    write_hex(f"{args.out}/curve.hex", curve, 4)
    write_hex(f"{args.out}/values.hex", values.reshape(-1).tolist(), 2)
    write_hex(f"{args.out}/ram.hex", ram, WORD_HEX)
    write_hex(f"{args.out}/state.hex", [layout.state_word(d, 0) for d in range(layout.trials)], WORD_HEX)
    np.save(f"{args.out}/values.npy", values)
    np.save(f"{args.out}/ram.npy", np.array([f"{w:050x}" for w in ram]))

    plusargs = {
        "channel_log2": case["c"], "time_sum": case["s"], "decreasing": int(case["decreasing"]),
        "k0": case["k0"], "dk": case["dk"], "groups": case["groups"], "widths": case["widths"],
        "runs": len(runs), "records0": runs[0], "records1": runs[-1],
        "records_max": max(runs) + 1,
        "commit_record": case.get("commit_record", 0), "commit_offset": case.get("commit_offset", 0),
        "restart_gap": case.get("restart_gap", 0), "reset_break": case.get("reset_break", 0),
        "value_words": layout.value_words, "state_start": layout.state_start,
        "region_end": layout.region_end,
    }
    print(" ".join(f"+{key}={value}" for key, value in plusargs.items()))


def read_dumps(path):
    dumps, baselines, stats = {}, {}, []
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = 0
    while index < len(lines):
        fields = lines[index].split()
        index += 1
        if not fields:
            continue
        if fields[0] in ("D", "B"):
            count = int(fields[-1])
            words = [int(text, 16) for text in lines[index:index + count]]
            index += count
            if fields[0] == "D":
                dumps[(int(fields[1]), int(fields[2]))] = words
            else:
                baselines[int(fields[1])] = words
        elif fields[0] == "S":
            stats.append(tuple(int(x) for x in fields[1:]))
    return dumps, baselines, stats


def expected_ring(layout, values, d, time_in):
    """Partial sums held in the bins of a ring after the walk of time_in.

    Bin j last opened output time t with t + m_d = j modulo B_d, at most
    time_in. It holds the terms y_{t+delta}[o] that have arrived by time_in.
    Bins never opened in the run are returned as -1.
    """
    ring = layout.ring[d]
    bins = np.arange(ring)
    opened = bins + ring * ((time_in - bins) // ring)
    output_time = opened - layout.small[d]
    delay = np.array(layout.delay[d])
    source = output_time[:, None] + delay[None, :]
    arrived = (source <= time_in) & (bins[:, None] <= time_in)
    terms = np.where(arrived, values[np.clip(source, 0, time_in), np.arange(len(delay))[None, :]], 0)
    totals = terms.sum(axis=1)
    return np.where(bins <= time_in, totals, -1)


def check(args):
    case = CASES[args.case]
    values = np.load(f"{args.out}/values.npy")
    ram = [int(text, 16) for text in np.load(f"{args.out}/ram.npy")]
    curve = [int(line, 16) for line in open(f"{args.out}/curve.hex")]
    layout = Layout(case, curve)
    dumps, baselines, stats = read_dumps(args.dump)
    runs = case["records"]
    failures = []

    def fail(text):
        failures.append(text)
        if len(failures) <= 20:
            print(f"FAIL {args.case}: {text}")

    # Walks that must have completed in each run
    walked = []
    for run, records in enumerate(runs):
        if run < len(runs) - 1:
            walked.append(case["commit_record"])
        else:
            walked.append(records)

    for run in range(len(runs)):
        baseline = ram if run == 0 else baselines.get(run)
        if baseline is None:
            fail(f"no baseline dump for run {run}")
            continue
        for time_in in range(walked[run]):
            words = dumps.get((run, time_in))
            if words is None:
                fail(f"run {run}: no dump after time sample {time_in}")
                continue
            expected = list(baseline)
            # Value store slot of this record, padded with zeros
            slot = time_in % 2
            for index in range(layout.value_words):
                word = 0
                for field in range(VALUES_PER_WORD):
                    channel = index * VALUES_PER_WORD + field
                    if channel < layout.channels:
                        word |= int(values[run, time_in, channel]) << (8 * field)
                expected[layout.region_start + slot * layout.value_words + index] = word
            other = layout.region_start + (1 - slot) * layout.value_words
            skip = set(range(other, other + layout.value_words))
            # State words as the testbench's boxcar stand-in left them
            for d in range(layout.trials):
                pointer = (time_in + 1) % layout.ring[d]
                expected[layout.state_start + 2 * d] = layout.state_word(d, pointer)
                expected[layout.state_start + 2 * d + 1] = state_b(d, time_in)
            # Rings
            for d in range(layout.trials):
                for bin_index, value in enumerate(expected_ring(layout, values[run], d, time_in)):
                    if value < 0:
                        continue
                    address = layout.base[d] + bin_index // 8
                    shift = BIN_W * (bin_index % 8)
                    expected[address] = (expected[address] & ~(BIN_MASK << shift)) | (int(value) << shift)
            for address, (got, want) in enumerate(zip(words, expected)):
                if address in skip or got == want:
                    continue
                detail = describe(layout, address, got, want)
                fail(f"run {run} after time sample {time_in}: word {address} {detail}")

    # Rate: the walk cycle rule and the admission bound
    x = layout.rate_x()
    bound = 16 * (x + 2) / 15
    fixed = 32 * layout.groups + 64
    worst = 0
    for run, time_in, cycles, uncounted, late in stats:
        worst = max(worst, cycles)
        if cycles > bound:
            fail(f"run {run} time sample {time_in}: walk took {cycles} cycles, bound {bound:.0f}")
        if uncounted > fixed:
            fail(f"run {run} time sample {time_in}: {uncounted} cycles without a step, "
                 f"a grant or a filterbank access, {fixed} allowed")
        if late:
            fail(f"run {run} time sample {time_in}: walk ended after the next close mark")
    expected_stats = sum(walked)
    if len(stats) != expected_stats:
        fail(f"{len(stats)} time samples measured, {expected_stats} expected")

    if failures:
        print(f"FAIL {args.case}: {len(failures)} mismatches")
        return 1
    print(f"PASS {args.case}: {expected_stats} time samples, X {x}, bound {bound:.0f}, "
          f"longest walk {worst} cycles")
    return 0


def state_b(d, time_in):
    # The testbench's boxcar stand-in writes a recognizable word B
    return (d << 16 | time_in) & ((1 << 200) - 1)


def describe(layout, address, got, want):
    if layout.state_start + 2 * layout.trials <= address < layout.region_end:
        d = max(t for t in range(layout.trials) if layout.base[t] <= address)
        fields = []
        for field in range(8):
            g = (got >> (BIN_W * field)) & BIN_MASK
            w = (want >> (BIN_W * field)) & BIN_MASK
            if g != w:
                bin_index = 8 * (address - layout.base[d]) + field
                fields.append(f"bin {bin_index} got {g} want {w}")
        return f"(trial {d}) " + ", ".join(fields)
    return f"got {got:050x} want {want:050x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["generate", "check", "list"])
    parser.add_argument("--case")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    parser.add_argument("--dump")
    args = parser.parse_args()
    if args.command == "list":
        for name, case in CASES.items():
            print(name, case["log2_points"])
        return 0
    if args.command == "generate":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
