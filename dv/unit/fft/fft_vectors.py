#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import fft_model  # noqa: E402

DATA_MAX = fft_model.DATA_MAX
NOISE_RMS = 8500.0
ALTERNATE_SHIFT = 0x15555
# White noise at the PFB level must meet -60 dB. A tone has to stay small at
# the input to keep its bin below the clip (about 100 LSB amplitude at 2^17),
# so rounding noise limits its bound.
ERROR_BOUND_DB = {"noise": -60.0, "complex_tone": -40.0, "real_tone": -40.0}


# SCENARIO

def make_frames(kind, log2_points, shift, rng):
    points = 1 << log2_points
    n = np.arange(points)
    # a tone's bin must stay below the clip after the schedule's gain
    tone = 0.4 * DATA_MAX * 2.0 ** fft_model.shift_count(shift, log2_points) / points
    if kind == "noise":
        re = rng.normal(0.0, NOISE_RMS, points)
        im = rng.normal(0.0, NOISE_RMS, points)
    elif kind == "complex_tone":
        k = int(rng.integers(1, points))
        phase = 2 * np.pi * (k * n / points + rng.random())
        re = tone * np.cos(phase)
        im = tone * np.sin(phase)
    elif kind == "real_tone":
        frequency = rng.uniform(0.01, 0.49)
        re = 1.5 * tone * np.cos(2 * np.pi * frequency * n)
        im = 1.5 * tone * np.sin(2 * np.pi * 0.5 * frequency * n + 1.0)
    elif kind.startswith("square"):
        period = 16 if kind == "square" else 6
        level = np.where((n // (period // 2)) % 2 == 0, DATA_MAX, -DATA_MAX)
        re = level
        im = -level
    else:
        raise ValueError(kind)
    re = np.clip(np.round(re), -DATA_MAX, DATA_MAX).astype(np.int64)
    im = np.clip(np.round(im), -DATA_MAX, DATA_MAX).astype(np.int64)
    return re, im


def scenario(log2_points, full):
    """Runs of frames: (kind, config_count, shift, zero_filled)."""
    default = fft_model.DEFAULT_SHIFT
    if full:
        return [
            [("noise", 1, default, 0), ("complex_tone", 1, default, 0), ("square", 1, default, 1),
             ("noise", 1, default, 0)],
            [("noise", 2, default, 0), ("noise", 3, ALTERNATE_SHIFT, 0)],
        ]
    return [
        [("noise", 1, default, 0), ("noise", 1, default, 1), ("complex_tone", 1, default, 0),
         ("real_tone", 1, default, 0), ("noise", 1, default, 0)],
        [("noise", 2, default, 0), ("real_tone", 2, default, 0), ("noise", 2, default, 0),
         ("noise", 3, ALTERNATE_SHIFT, 0), ("complex_tone", 3, ALTERNATE_SHIFT, 0),
         ("noise", 3, ALTERNATE_SHIFT, 0)],
        [("noise", 4, default, 0), ("square", 4, default, 0), ("noise", 4, default, 1),
         ("square_fast", 4, default, 0), ("noise", 4, default, 0)],
    ]


def generate(log2_points, directory, full, seed):
    rng = np.random.default_rng(seed)
    cycles_per_frame = 1 << (log2_points - 3)
    gap = fft_model.latency(log2_points) + 5
    runs = scenario(log2_points, full)
    lines = []
    frames_re, frames_im, kinds, shifts, zero_filled, run_of_frame = [], [], [], [], [], []
    spectrum = 0
    shift_now = fft_model.DEFAULT_SHIFT

    # idle cycles after reset
    for _ in range(7):
        lines.append(idle_line(shift_now))
    for run_index, run in enumerate(runs):
        for kind, config_count, shift, zero in run:
            re, im = make_frames(kind, log2_points, shift, rng)
            frames_re.append(re)
            frames_im.append(im)
            kinds.append(kind)
            shifts.append(shift)
            zero_filled.append(zero)
            run_of_frame.append(run_index)
            shift_now = shift
            for t in range(cycles_per_frame):
                start = int(t == 0)
                end = int(t == cycles_per_frame - 1)
                fields = [1, start, end, config_count, spectrum, zero, shift]
                for lane in range(8):
                    fields += [int(re[8 * t + lane]) & 0x3FFFF, int(im[8 * t + lane]) & 0x3FFFF]
                lines.append(" ".join(f"{value:x}" for value in fields))
            spectrum += 1
        for _ in range(gap):
            lines.append(idle_line(shift_now))
    directory.mkdir(parents=True, exist_ok=True)
    (directory / "stimulus.txt").write_text("\n".join(lines) + "\n")
    np.savez(directory / "frames.npz", re=np.array(frames_re), im=np.array(frames_im),
             kinds=np.array(kinds), shifts=np.array(shifts), zero_filled=np.array(zero_filled),
             run_of_frame=np.array(run_of_frame))
    print(f"stimulus: {len(lines)} cycles, {len(kinds)} frames, {len(runs)} runs")


def idle_line(shift):
    return " ".join(f"{value:x}" for value in [0, 0, 0, 0, 0, 0, shift] + [0] * 16)


# CHECK

def to_signed(value):
    return value - (1 << 18) if value & (1 << 17) else value


def read_output(path):
    beats, frame_info, sticky, starts = [], [], [], []
    current = None
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "S":
            sticky.append(int(fields[1], 16))
        elif fields[0] == "I":
            starts.append(int(fields[1]))
        elif fields[0] == "B":
            cycle, start, end = int(fields[1]), int(fields[2]), int(fields[3])
            values = [to_signed(int(v, 16)) for v in fields[7:]]
            if start:
                current = {"cycle": cycle, "spectrum": int(fields[4], 16), "beats": []}
            if current is None:
                raise ValueError("beat outside a frame")
            current["beats"].append(values)
            if end:
                current["overflow"] = int(fields[5])
                current["zero_filled"] = int(fields[6])
                frame_info.append(current)
                current = None
    return frame_info, sticky, starts


def check(log2_points, directory):
    data = np.load(directory / "frames.npz")
    frames_re, frames_im = data["re"], data["im"]
    kinds, shifts = data["kinds"], data["shifts"]
    zero_filled, run_of_frame = data["zero_filled"], data["run_of_frame"]
    outputs, sticky, starts = read_output(directory / "output.txt")
    points = 1 << log2_points
    cycles_per_frame = points // 8
    errors = []

    expected_re, expected_im, overflow = fft_model.fft_frames(frames_re, frames_im, shifts, log2_points)
    bins = fft_model.output_bins(log2_points)

    if len(outputs) != len(kinds):
        errors.append(f"{len(outputs)} output frames, expected {len(kinds)}")
    if len(starts) != len(kinds):
        errors.append(f"{len(starts)} input frames seen, expected {len(kinds)}")
    worst = {}
    for f, frame in enumerate(outputs[:len(kinds)]):
        beats = np.array(frame["beats"])
        if beats.shape != (cycles_per_frame, 16):
            errors.append(f"frame {f}: {beats.shape[0]} beats")
            continue
        got_re = beats[:, 0::2].reshape(-1)
        got_im = beats[:, 1::2].reshape(-1)
        mismatches = np.count_nonzero((got_re != expected_re[f]) | (got_im != expected_im[f]))
        if mismatches:
            first = int(np.argmax((got_re != expected_re[f]) | (got_im != expected_im[f])))
            errors.append(f"frame {f} ({kinds[f]}): {mismatches} points differ from the model, first at "
                          f"stream index {first}: got ({got_re[first]}, {got_im[first]}) expected "
                          f"({expected_re[f][first]}, {expected_im[f][first]})")
        if frame["spectrum"] != f:
            errors.append(f"frame {f}: tag spectrum {frame['spectrum']}")
        if frame["overflow"] != int(overflow[f].any()):
            errors.append(f"frame {f} ({kinds[f]}): status.fft_overflow {frame['overflow']}, model "
                          f"{int(overflow[f].any())}")
        if frame["zero_filled"] != int(zero_filled[f]):
            errors.append(f"frame {f}: status.zero_filled {frame['zero_filled']}")
        if f < len(starts):
            latency = frame["cycle"] - starts[f]
            if latency != fft_model.latency(log2_points):
                errors.append(f"frame {f}: latency {latency}, documented {fft_model.latency(log2_points)}")
        if kinds[f].startswith("square"):
            if not overflow[f].any():
                errors.append(f"frame {f}: square wave did not saturate in the model")
            if np.abs(got_re).max() > DATA_MAX or np.abs(got_im).max() > DATA_MAX:
                errors.append(f"frame {f}: output beyond +/-{DATA_MAX}")
        else:
            if overflow[f].any():
                errors.append(f"frame {f} ({kinds[f]}): saturated, so NumPy cannot check it")
            # independent check against NumPy
            natural = np.zeros(points, dtype=complex)
            natural[bins] = got_re + 1j * got_im
            reference = np.fft.fft(frames_re[f] + 1j * frames_im[f])
            reference /= 2.0 ** fft_model.shift_count(int(shifts[f]), log2_points)
            error_db = 10 * np.log10(np.sum(np.abs(natural - reference) ** 2) / np.sum(np.abs(reference) ** 2))
            worst[kinds[f]] = max(worst.get(kinds[f], -999.0), error_db)
            if error_db > ERROR_BOUND_DB[str(kinds[f])]:
                errors.append(f"frame {f} ({kinds[f]}): error against NumPy {error_db:.1f} dB")

    runs = int(run_of_frame.max()) + 1
    if len(sticky) != runs:
        errors.append(f"{len(sticky)} sticky readings, expected {runs}")
    for run in range(min(runs, len(sticky))):
        model_bits = overflow[run_of_frame == run].any(axis=0)
        model_word = sum(1 << s for s in range(log2_points) if model_bits[s])
        if sticky[run] != model_word:
            errors.append(f"run {run}: overflow pulses {sticky[run]:05x}, model {model_word:05x}")
        else:
            print(f"run {run}: stage overflow bits {sticky[run]:05x} match the model")

    for kind, value in sorted(worst.items()):
        print(f"worst error against NumPy for {kind}: {value:.1f} dB (bound {ERROR_BOUND_DB[kind]:.0f} dB)")
    for error in errors[:20]:
        print("ERROR", error)
    if errors:
        print(f"FAIL fft model check LOG2_POINTS={log2_points}")
        return 1
    print(f"PASS fft model check LOG2_POINTS={log2_points}, {len(outputs)} frames bit-exact")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["generate", "check"])
    parser.add_argument("log2_points", type=int)
    parser.add_argument("directory", type=pathlib.Path)
    parser.add_argument("--full", action="store_true")
    parser.add_argument("--seed", type=int, default=11)
    arguments = parser.parse_args()
    if arguments.action == "generate":
        generate(arguments.log2_points, arguments.directory, arguments.full, arguments.seed)
        return 0
    return check(arguments.log2_points, arguments.directory)


if __name__ == "__main__":
    sys.exit(main())
