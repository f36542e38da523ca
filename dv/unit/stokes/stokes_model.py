#!/usr/bin/env python3
"""Vector generator and checker for the Stokes unit testbench."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "separate"))
from separate_model import (STATUS_FIELDS, TAG_FIELDS, pack_frame,  # noqa: E402
                            signed, unpack_frame)

LATENCY = 7
CYCLES = 128  # beats per frame, the unit does not depend on the size
DATA_MAX = (1 << 17) - 1


# MODEL
def round_shift(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def stokes(x, y, shift):
    """x, y: (channels, 2) integer arrays. Returns values and saturation flags."""
    xr, xi = int(x[0]), int(x[1])
    yr, yi = int(y[0]), int(y[1])
    raw = [xr * xr + xi * xi, yr * yr + yi * yi, xr * yr + xi * yi, xi * yr - xr * yi]
    limits = [(0, 65535), (0, 65535), (-32768, 32767), (-32768, 32767)]
    values = []
    saturated = False
    for value, (low, high) in zip(raw, limits):
        q = round_shift(value, shift)
        if q < low or q > high:
            saturated = True
        values.append(min(max(q, low), high))
    return values, saturated


# STIMULUS
def generate(args):
    rng = np.random.default_rng(args.seed)
    lines = []
    expected = []

    def random_tag(config_count):
        return {"spectrum": int(rng.integers(0, 1 << 48)),
                "pps_count": int(rng.integers(0, 1 << 32)),
                "sample_offset": int(rng.integers(0, 1 << 32)),
                "config_count": config_count, "diode_on": int(rng.integers(0, 2))}

    def random_status():
        count = int(rng.choice([0, int(rng.integers(0, 1 << 16)), 65535, 65000]))
        return {"zero_filled": int(rng.integers(0, 2)),
                "diode_transition": int(rng.integers(0, 2)),
                "fft_overflow": int(rng.integers(0, 2)),
                "saturation_count": count}

    def data_for(kind, scale):
        shape = (CYCLES * 4, 2)
        if kind == "full_scale":
            return (rng.choice([-DATA_MAX, DATA_MAX], shape), rng.choice([-DATA_MAX, DATA_MAX], shape))
        if kind == "extreme":
            return (rng.choice([-DATA_MAX - 1, DATA_MAX, 0], shape),
                    rng.choice([-DATA_MAX - 1, DATA_MAX, 1], shape))
        x = np.clip(np.rint(rng.normal(0, scale, shape)), -DATA_MAX - 1, DATA_MAX).astype(np.int64)
        y = np.clip(np.rint(rng.normal(0, scale, shape)), -DATA_MAX - 1, DATA_MAX).astype(np.int64)
        return x, y

    # runs of frames: (config_count, cfg shift, kind, noise scale)
    runs = [
        [(1, 0, "noise", 150), (1, 0, "noise", 200), (2, 1, "noise", 300)],
        [(3, 17, "full_scale", 0), (3, 9, "noise", 2e4), (4, 20, "noise", 3e4),
         (5, 31, "extreme", 0), (6, 12, "noise", 5e3), (6, 0, "noise", 5e3)],
        [(7, 5, "noise", 1000), (8, 16, "full_scale", 0), (9, 18, "extreme", 0),
         (10, 2, "noise", 20)],
    ]
    loaded = None
    for run in runs:
        for config_count, cfg_shift, kind, scale in run:
            tag = random_tag(config_count)
            status = random_status()
            if loaded is None or loaded[0] != config_count:
                loaded = (config_count, cfg_shift)
            shift = loaded[1]
            x, y = data_for(kind, scale)
            outputs = []
            count = 0
            for k in range(CYCLES * 4):
                values, saturated = stokes(x[k], y[k], shift)
                outputs.append(values)
                count += int(saturated)
            out_status = dict(status)
            out_status["saturation_count"] = min(65535, status["saturation_count"] + min(count, 65535))
            expected.append({"start": len(lines), "tag": tag, "status": out_status,
                             "values": outputs, "event": count > 0, "kind": kind,
                             "shift": shift, "count": count})
            for c in range(CYCLES):
                # the host may change cfg at any time, only a new count loads it
                shown_shift = cfg_shift if c < 3 else int(rng.integers(0, 32))
                if c == 0:
                    shown_shift = cfg_shift
                word = pack_frame(1, int(c == 0), int(c == CYCLES - 1),
                                  tag if c == 0 else random_tag(int(rng.integers(0, 1 << 16))),
                                  status if c == CYCLES - 1 else random_status())
                x_word = 0
                y_word = 0
                for i in reversed(range(4)):
                    k = 4 * c + i
                    x_word = (x_word << 36) | ((int(x[k][0]) & 0x3FFFF) << 18) | (int(x[k][1]) & 0x3FFFF)
                    y_word = (y_word << 36) | ((int(y[k][0]) & 0x3FFFF) << 18) | (int(y[k][1]) & 0x3FFFF)
                lines.append((((shown_shift << 151) | word) << 288) | (x_word << 144) | y_word)
        for _ in range(int(rng.integers(5, 40))):
            lines.append(int(rng.integers(0, 32)) << (151 + 288))

    with open(args.vectors, "w") as handle:
        for line in lines:
            handle.write(f"{line:x}\n")
    np.save(args.expected, np.array(expected, dtype=object), allow_pickle=True)
    print(len(lines))


# CHECK
def check(args):
    expected = list(np.load(args.expected, allow_pickle=True))
    beats = []
    events = []
    with open(args.output) as handle:
        for line in handle:
            cycle, frame_word, data_word, event = line.split()
            cycle = int(cycle)
            frame = unpack_frame(int(frame_word, 16))
            if int(event):
                events.append(cycle)
            if frame[0]:
                beats.append((cycle, frame, int(data_word, 16)))
    errors = []
    if len(beats) != len(expected) * CYCLES:
        errors.append(f"{len(beats)} output beats, expected {len(expected) * CYCLES}")
    want_events = []
    saturations = 0
    for index, spectrum in enumerate(expected):
        chunk = beats[index * CYCLES:(index + 1) * CYCLES]
        if len(chunk) < CYCLES:
            errors.append(f"spectrum {index}: truncated")
            break
        if chunk[0][0] != spectrum["start"] + LATENCY:
            errors.append(f"spectrum {index}: starts at {chunk[0][0]}, expected {spectrum['start'] + LATENCY}")
        mismatches = 0
        for c, (cycle, (valid, start, end, tag, status), data) in enumerate(chunk):
            if start != int(c == 0) or end != int(c == CYCLES - 1):
                errors.append(f"spectrum {index}: frame marks wrong at beat {c}")
            if c == 0 and tag != spectrum["tag"]:
                errors.append(f"spectrum {index}: tag differs")
            if c == CYCLES - 1:
                if status != spectrum["status"]:
                    errors.append(f"spectrum {index}: status {status}, expected {spectrum['status']}")
                if spectrum["event"]:
                    want_events.append(cycle)
            for i in range(4):
                item = (data >> (64 * i)) & ((1 << 64) - 1)
                got = [(item >> 48) & 0xFFFF, (item >> 32) & 0xFFFF,
                       signed(item >> 16, 16), signed(item, 16)]
                if got != spectrum["values"][4 * c + i]:
                    if mismatches == 0:
                        errors.append(f"spectrum {index} ({spectrum['kind']}, shift {spectrum['shift']}): "
                                      f"channel {4 * c + i} {got}, expected {spectrum['values'][4 * c + i]}")
                    mismatches += 1
        saturations += spectrum["count"]
        if mismatches:
            errors.append(f"spectrum {index}: {mismatches} channels differ")
    if events != want_events:
        errors.append(f"saturation events at {events[:8]}, expected {want_events[:8]}")
    print(f"{len(expected)} spectra, {saturations} saturated channels, {len(want_events)} events")
    for line in errors[:20]:
        print("ERROR", line)
    print("PASS stokes" if not errors else "FAIL stokes")
    return 0 if not errors else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "check"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors")
    parser.add_argument("--expected")
    parser.add_argument("--output")
    args = parser.parse_args()
    if args.mode == "generate":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
