#!/usr/bin/env python3
import argparse
import os

import numpy as np

DATA_MAX = (1 << 17) - 1
LANES = 8


def prototype(points):
    """Default windowed-sinc prototype, quantized to the stored scale."""
    taps = 4 * points
    n = np.arange(taps)
    a = (0.35875, 0.48829, 0.14127, 0.01168)
    phase = 2 * np.pi * n / (taps - 1)
    window = a[0] - a[1] * np.cos(phase) + a[2] * np.cos(2 * phase) - a[3] * np.cos(3 * phase)
    h = np.sinc((n - (taps - 1) / 2) / points) * window
    return np.clip(np.round(h * (1 << 17)), -DATA_MAX, DATA_MAX).astype(np.int64)


def full_filter(stored, points):
    """Expand the stored half (taps 0 and 1) to all 4N coefficients."""
    h = np.zeros(4 * points, dtype=np.int64)
    h[: 2 * points] = stored
    h[2 * points:] = stored[::-1]
    return h


def spectrum(h, frames, points):
    """Output of one polarization for input frames S-3..S (oldest first)."""
    acc = np.zeros(points, dtype=np.int64)
    for tap in range(4):
        acc += h[tap * points:(tap + 1) * points] * frames[tap].astype(np.int64)
    y = (acc + 128) >> 8
    return np.clip(y, -DATA_MAX, DATA_MAX)


def run_outputs(h, x_frames, y_frames, status, points):
    """Expected output frames of one run: list of (spectrum, re, im, zero_filled)."""
    result = []
    for s in range(3, len(x_frames)):
        re = spectrum(h, x_frames[s - 3:s + 1], points)
        im = spectrum(h, y_frames[s - 3:s + 1], points)
        zero_filled = any(status[k][0] for k in range(s - 3, s + 1))
        result.append((s, re, im, zero_filled, status[s][1]))
    return result


def lanes_hex(samples, width):
    """Pack lane values (lane 0 in the low bits) as one hex word."""
    word = 0
    mask = (1 << width) - 1
    for lane, value in enumerate(samples):
        word |= (int(value) & mask) << (width * lane)
    return format(word, "x")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log2-points", type=int, default=10)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    points = 1 << args.log2_points
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Random coefficients over the full range, and the default prototype check
    stored = rng.integers(-DATA_MAX, DATA_MAX + 1, 2 * points)
    stored[0:8] = [DATA_MAX, -DATA_MAX, 0, 1, -1, 65536, -65536, 12345]
    # Branch 100 and its mirror sum to exactly -2^25 for -128 on every tap,
    # which rounds to -131072 and must saturate to -131071
    for n in (100, points + 100, points - 1 - 100, 2 * points - 1 - 100):
        stored[n] = 65536
    default = prototype(points)
    h_random = full_filter(stored, points)
    h_default = full_filter(default[:2 * points], points)
    assert np.array_equal(h_default, default)

    for name, values in (("coef.hex", stored), ("coef_default.hex", default[:2 * points])):
        with open(os.path.join(args.out, name), "w") as f:
            for value in values:
                f.write(format(int(value) & 0x3FFFF, "05x") + "\n")

    # Random samples, full-scale samples that saturate, a run cut by a reset,
    # and noise of 20 LSB rms through the default prototype after it
    runs = []
    run_frames = (8, 6, 5, 5)
    for run, frames in enumerate(run_frames):
        if run == 3:
            x = np.round(rng.normal(0, 20, (frames, points))).clip(-128, 127).astype(np.int64)
            y = np.round(rng.normal(0, 20, (frames, points))).clip(-128, 127).astype(np.int64)
        elif run != 1:
            x = rng.integers(-128, 128, (frames, points))
            y = rng.integers(-128, 128, (frames, points))
        else:
            x = rng.choice([-128, 127], (frames, points))
            x[:, 100] = -128
            x[:, points - 1 - 100] = -128
            y = np.round(rng.normal(0, 20, (frames, points))).clip(-128, 127).astype(np.int64)
        status = [(int(rng.random() < 0.2), int(rng.random() < 0.3)) for _ in range(frames)]
        runs.append((x, y, status))

    with open(os.path.join(args.out, "input.hex"), "w") as fin, \
            open(os.path.join(args.out, "expected.hex"), "w") as fexp, \
            open(os.path.join(args.out, "frames.hex"), "w") as fframes:
        for run, (x, y, status) in enumerate(runs):
            for frame in range(len(x)):
                fframes.write(f"{run:x} {frame:x} {status[frame][0]:x} {status[frame][1]:x}\n")
                for cycle in range(points // LANES):
                    sl = slice(cycle * LANES, (cycle + 1) * LANES)
                    fin.write(lanes_hex(x[frame][sl], 8) + " " + lanes_hex(y[frame][sl], 8) + "\n")
            h = h_default if run == 3 else h_random
            outputs = run_outputs(h, x, y, status, points)
            if run == 3:
                rms = np.sqrt(np.mean([np.mean(o[1].astype(float) ** 2) for o in outputs]))
                print(f"default prototype, 20 LSB rms input: output rms {rms:.0f} LSB")
            for s, re, im, zero_filled, transition in outputs:
                for cycle in range(points // LANES):
                    sl = slice(cycle * LANES, (cycle + 1) * LANES)
                    words = []
                    for lane in range(LANES):
                        words.append(((int(re[sl][lane]) & 0x3FFFF) << 18) | (int(im[sl][lane]) & 0x3FFFF))
                    fexp.write(lanes_hex(words, 36) + f" {run:x} {s:x} {zero_filled:x} {transition:x}\n")

    with open(os.path.join(args.out, "sizes.txt"), "w") as f:
        f.write(" ".join(str(n) for n in run_frames) + "\n")


if __name__ == "__main__":
    main()
