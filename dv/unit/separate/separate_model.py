#!/usr/bin/env python3
"""Vector generator and checker for the separation unit testbench."""
import argparse
import sys

import numpy as np

DATA_MAX = (1 << 17) - 1
LATENCY = 6  # output register stages after the one-frame hold

# kfs_frame_t field widths, most significant first
TAG_FIELDS = [("spectrum", 48), ("pps_count", 32), ("sample_offset", 32),
              ("config_count", 16), ("diode_on", 1)]
STATUS_FIELDS = [("zero_filled", 1), ("diode_transition", 1),
                 ("fft_overflow", 1), ("saturation_count", 16)]
FRAME_W = 3 + sum(w for _, w in TAG_FIELDS) + sum(w for _, w in STATUS_FIELDS)


def pack_fields(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def unpack_fields(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_frame(valid, start, end, tag, status):
    word = (valid << 2) | (start << 1) | end
    word = (word << 129) | pack_fields(TAG_FIELDS, tag)
    word = (word << 19) | pack_fields(STATUS_FIELDS, status)
    return word


def unpack_frame(word):
    status = unpack_fields(STATUS_FIELDS, word & ((1 << 19) - 1))
    tag = unpack_fields(TAG_FIELDS, (word >> 19) & ((1 << 129) - 1))
    control = word >> 148
    return (control >> 2) & 1, (control >> 1) & 1, control & 1, tag, status


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_complex(re, im):
    return ((int(re) & 0x3FFFF) << 18) | (int(im) & 0x3FFFF)


def reverse_bits(value, width):
    return int(format(value, f"0{width}b")[::-1], 2)


# MODEL
def halve(total):
    half = total >> 1
    if (total & 1) and (half & 1):
        half += 1
    return max(-DATA_MAX, min(DATA_MAX, half))


def separate(z_re, z_im):
    n = len(z_re)
    x = np.zeros((n // 2, 2), dtype=np.int64)
    y = np.zeros((n // 2, 2), dtype=np.int64)
    for k in range(n // 2):
        p = (n - k) % n
        a_k, b_k = int(z_re[k]), int(z_im[k])
        a_p, b_p = int(z_re[p]), int(z_im[p])
        x[k] = (halve(a_k + a_p), halve(b_k - b_p))
        y[k] = (halve(b_k + b_p), halve(a_p - a_k))
    return x, y


# STIMULUS
def quantize(values):
    return np.clip(np.rint(values), -DATA_MAX, DATA_MAX).astype(np.int64)


def make_frames(n, rng):
    """Spectra of the test, each with its kind, Z and the real inputs."""
    frames = []
    t = np.arange(n)

    def add(kind, x=None, y=None, z_re=None, z_im=None):
        scale = 1.0
        if z_re is None:
            # peak component at 2^16, well inside the 18-bit range
            z = np.fft.fft((0 if x is None else x) + 1j * (0 if y is None else y))
            scale = 2.0 ** 16 / max(np.max(np.abs(z.real)), np.max(np.abs(z.imag)))
            z_re, z_im = quantize(z.real * scale), quantize(z.imag * scale)
        frames.append({"kind": kind, "re": z_re, "im": z_im, "x": x, "y": y, "scale": scale})

    # random Z over the full range, extremes included
    for _ in range(5):
        z_re = rng.integers(-DATA_MAX, DATA_MAX + 1, n)
        z_im = rng.integers(-DATA_MAX, DATA_MAX + 1, n)
        extremes = rng.integers(0, n, n // 16)
        z_re[extremes] = rng.choice([-DATA_MAX, DATA_MAX], len(extremes))
        z_im[extremes] = rng.choice([-DATA_MAX, DATA_MAX], len(extremes))
        add("random", z_re=z_re, z_im=z_im)

    # X-only noise with a tone, tone at DC, tone at the N/2 bin, Y only
    for _ in range(3):
        add("x_only", x=rng.normal(0, 20, n) + 30 * np.cos(2 * np.pi * 0.1285 * t))
    add("dc", x=np.full(n, 40.0) + rng.normal(0, 1, n))
    add("nyquist", x=40.0 * (-1.0) ** t)
    add("y_only", y=rng.normal(0, 20, n))
    return frames


def generate(args):
    n = 1 << args.log2_points
    cycles = n // 8
    rng = np.random.default_rng(args.seed)
    frames = make_frames(n, rng)

    # Runs of 5, 3, 4 and 2 frames with gaps longer than a flush. The second
    # run is cut by a reset in the middle of its third frame.
    extra = []
    for _ in range(3):
        extra.append({"kind": "random", "re": rng.integers(-DATA_MAX, DATA_MAX + 1, n),
                      "im": rng.integers(-DATA_MAX, DATA_MAX + 1, n), "x": None, "y": None})
    runs = [frames[0:5], extra, frames[5:9], frames[9:11]]
    reset_run = 1
    lines = []
    expected = []
    spectrum = int(rng.integers(0, 1 << 40))
    order = [reverse_bits(i, args.log2_points) for i in range(n)]
    for run_index, run in enumerate(runs):
        run_expected = []
        for frame_index, frame in enumerate(run):
            tag = {"spectrum": spectrum, "pps_count": int(rng.integers(0, 1 << 32)),
                   "sample_offset": int(rng.integers(0, 1 << 32)),
                   "config_count": run_index + 1, "diode_on": int(rng.integers(0, 2))}
            status = {"zero_filled": int(rng.integers(0, 2)),
                      "diode_transition": int(rng.integers(0, 2)),
                      "fft_overflow": int(rng.integers(0, 2)),
                      "saturation_count": int(rng.integers(0, 1 << 16))}
            spectrum += 1
            start_cycle = len(lines)
            if run_index == reset_run and frame_index == len(run) - 1:
                # reset for three cycles in mid-frame, valid low with it
                for _ in range(cycles // 2):
                    lines.append(lines[-cycles])
                reset_cycle = len(lines)
                for _ in range(3):
                    lines.append(1 << (FRAME_W + 288))
                for item in run_expected:
                    item["cut"] = reset_cycle + 1
                break
            for c in range(cycles):
                # tag and status fields are junk away from their beats
                junk_tag = {k: int(rng.integers(0, 1 << 16)) for k, _ in TAG_FIELDS}
                junk_status = {k: int(rng.integers(0, 1 << 16)) for k, _ in STATUS_FIELDS}
                word = pack_frame(1, int(c == 0), int(c == cycles - 1),
                                  tag if c == 0 else junk_tag,
                                  status if c == cycles - 1 else junk_status)
                data = 0
                for lane in reversed(range(8)):
                    b = order[8 * c + lane]
                    data = (data << 36) | pack_complex(frame["re"][b], frame["im"][b])
                lines.append((word << 288) | data)
            x_out, y_out = separate(frame["re"], frame["im"])
            run_expected.append({"start": start_cycle, "tag": tag, "status": status,
                                 "x": x_out, "y": y_out, "kind": frame["kind"],
                                 "frame": frame, "cut": None})
        expected += run_expected
        gap = cycles + 40 + 17 * run_index
        for _ in range(gap):
            lines.append(pack_frame(0, 0, 0, {k: 0 for k, _ in TAG_FIELDS},
                                    {k: 0 for k, _ in STATUS_FIELDS}) << 288)

    with open(args.vectors, "w") as handle:
        for line in lines:
            handle.write(f"{line:x}\n")
    np.save(args.expected, np.array(expected, dtype=object), allow_pickle=True)
    print(len(lines))


# CHECK
def parse_channels(word):
    values = np.zeros((4, 2), dtype=np.int64)
    for i in range(4):
        item = (word >> (36 * i)) & ((1 << 36) - 1)
        values[i] = (signed(item >> 18, 18), signed(item, 18))
    return values


def check(args):
    n = 1 << args.log2_points
    cycles = n // 8
    expected = list(np.load(args.expected, allow_pickle=True))
    errors = []
    beats = {}
    with open(args.output) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "HUNG":
                errors.append("output valid still high at the end")
                continue
            beats[int(parts[0])] = (int(parts[1], 16), int(parts[2], 16), int(parts[3], 16))

    wanted = 0
    for index, frame in enumerate(expected):
        first_cycle = frame["start"] + cycles + LATENCY
        stop = first_cycle + cycles if frame["cut"] is None else min(first_cycle + cycles, frame["cut"])
        x_out = np.zeros((n // 2, 2), dtype=np.int64)
        y_out = np.zeros((n // 2, 2), dtype=np.int64)
        present = 0
        for c in range(max(0, stop - first_cycle)):
            wanted += 1
            beat = beats.get(first_cycle + c)
            if beat is None:
                errors.append(f"frame {index}: beat {c} missing at {first_cycle + c}")
                break
            present += 1
            word, x_word, y_word = beat
            valid, start, end, tag, status = unpack_frame(word)
            if start != int(c == 0) or end != int(c == cycles - 1):
                errors.append(f"frame {index}: frame marks wrong at beat {c}")
            if c == 0 and tag != frame["tag"]:
                errors.append(f"frame {index}: tag {tag} != {frame['tag']}")
            if c == cycles - 1 and status != frame["status"]:
                errors.append(f"frame {index}: status {status} != {frame['status']}")
            x_out[4 * c:4 * c + 4] = parse_channels(x_word)
            y_out[4 * c:4 * c + 4] = parse_channels(y_word)
        channels = 4 * present
        bad = np.nonzero(np.any(x_out[:channels] != frame["x"][:channels], axis=1)
                         | np.any(y_out[:channels] != frame["y"][:channels], axis=1))[0]
        if len(bad):
            k = bad[0]
            errors.append(f"frame {index} ({frame['kind']}): {len(bad)} channels differ, first {k}: "
                          f"X {x_out[k]} Y {y_out[k]}, model X {frame['x'][k]} Y {frame['y'][k]}")
        if frame["cut"] is not None:
            print(f"frame {index}: {present} of {cycles} beats before the reset")
        if present < cycles:
            continue

        # independent check against numpy on real inputs
        source = frame["frame"]
        if source["kind"] in ("x_only", "dc", "nyquist"):
            x_power = np.sum(x_out.astype(float) ** 2)
            y_power = np.sum(y_out.astype(float) ** 2)
            reference = np.fft.fft(source["x"])[: n // 2] * source["scale"]
            error = np.sum(np.abs(x_out[:, 0] + 1j * x_out[:, 1] - reference) ** 2)
            if source["kind"] == "nyquist":
                if np.max(np.abs(x_out)) > 1 or np.max(np.abs(y_out)) > 1:
                    errors.append(f"frame {index}: N/2 tone leaks into the channels")
                continue
            ratio = 10 * np.log10(max(y_power, 1e-3) / x_power)
            error_db = 10 * np.log10(max(error, 1e-3) / np.sum(np.abs(reference) ** 2))
            print(f"frame {index} {source['kind']}: Y/X {ratio:.1f} dB, X error {error_db:.1f} dB")
            if ratio > -80:
                errors.append(f"frame {index}: Y only {ratio:.1f} dB below X")
            # input quantization and the halving each add at most half an LSB
            worst = max(np.max(np.abs(x_out[:, 0] - reference.real)),
                        np.max(np.abs(x_out[:, 1] - reference.imag)))
            if worst > 1.0:
                errors.append(f"frame {index}: X differs from numpy by {worst:.2f} LSB")
        if source["kind"] == "y_only":
            reference = np.fft.fft(source["y"])[: n // 2] * source["scale"]
            ratio = 10 * np.log10(max(np.sum(x_out.astype(float) ** 2), 1e-3)
                                  / np.sum(np.abs(reference) ** 2))
            print(f"frame {index} y_only: X/Y {ratio:.1f} dB")
            if ratio > -80:
                errors.append(f"frame {index}: X only {ratio:.1f} dB below Y")

    if len(beats) != wanted:
        errors.append(f"{len(beats)} output beats, expected {wanted}")
    for line in errors[:20]:
        print("ERROR", line)
    print(("PASS" if not errors else "FAIL") + f" separate LOG2_POINTS={args.log2_points}")
    return 0 if not errors else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "check"])
    parser.add_argument("--log2-points", type=int, required=True)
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
