#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import fft_model  # noqa: E402

TARGET_DB = -60.0
FRAMES = 6


def prototype(points):
    # four-term Blackman-Harris over 4N taps, symmetric, times the sinc
    n = np.arange(4 * points)
    terms = (0.35875, 0.48829, 0.14127, 0.01168)
    phase = 2 * np.pi * n / (4 * points - 1)
    window = terms[0] - terms[1] * np.cos(phase) + terms[2] * np.cos(2 * phase) - terms[3] * np.cos(3 * phase)
    return np.sinc((n - (4 * points - 1) / 2) / points) * window


def main():
    log2_points = int(sys.argv[1])
    points = 1 << log2_points
    rng = np.random.default_rng(5)
    h = prototype(points)
    taps = np.clip(np.floor(h * 2**17 + 0.5), -131071, 131071).astype(np.int64).reshape(4, points)
    x = np.clip(np.round(rng.normal(0, 20, (FRAMES + 3, points))), -128, 127).astype(np.int64)
    y = np.clip(np.round(rng.normal(0, 20, (FRAMES + 3, points))), -128, 127).astype(np.int64)

    # PFB as its document defines it, X real and Y imaginary
    def pfb(samples):
        total = sum(taps[t] * samples[t] for t in range(4))
        return np.clip((total + 128) >> 8, -131071, 131071)

    z_re = np.array([pfb(x[f:f + 4]) for f in range(FRAMES)])
    z_im = np.array([pfb(y[f:f + 4]) for f in range(FRAMES)])
    out_re, out_im, overflow = fft_model.fft_frames(z_re, z_im, [fft_model.DEFAULT_SHIFT] * FRAMES, log2_points)
    fixed = np.zeros((FRAMES, points), dtype=complex)
    fixed[:, fft_model.output_bins(log2_points)] = out_re + 1j * out_im

    gain = 2.0 ** (17 - 8 - fft_model.shift_count(fft_model.DEFAULT_SHIFT, log2_points))
    reference = np.array([np.fft.fft(sum(h.reshape(4, points)[t] * (x[f + t] + 1j * y[f + t]) for t in range(4)))
                          for f in range(FRAMES)]) * gain

    # ideal separation of the two real transforms
    k = np.arange(1, points // 2)

    def separate(z):
        mirror = np.conj(z[:, points - k])
        return (z[:, k] + mirror) / 2, (z[:, k] - mirror) / 2j

    status = 0
    for name, ours, theirs in zip(("X", "Y"), separate(fixed), separate(reference)):
        power = np.abs(ours) ** 2
        power_reference = np.abs(theirs) ** 2
        error_db = 10 * np.log10(np.sum((power - power_reference) ** 2) / np.sum(power_reference**2))
        print(f"LOG2_POINTS={log2_points} {name} channel power error {error_db:.1f} dB "
              f"(PFB rms {z_re.std():.0f} LSB)")
        if error_db > TARGET_DB or overflow.any():
            status = 1
    print(("FAIL" if status else "PASS") + f" default schedule LOG2_POINTS={log2_points}")
    return status


if __name__ == "__main__":
    sys.exit(main())
