import numpy as np

TAPS = 4
OUTPUT_SHIFT = 8
OUTPUT_MAX = 131071


def filter_frames(frames, coefficients):
    """frames: (count, N) int samples of consecutive spectra of one polarization;
    coefficients: the 2N stored values. Returns (count - 3, N) outputs for the
    spectra 3 .. count-1 of the run."""
    points = frames.shape[1]
    stored = np.asarray(coefficients, dtype=np.int64)
    full = np.concatenate([stored, stored[::-1]]).reshape(TAPS, points)
    count = frames.shape[0] - TAPS + 1
    acc = np.zeros((max(count, 0), points), dtype=np.int64)
    frames = frames.astype(np.int64)
    for t in range(TAPS):
        acc += full[t] * frames[t:t + count]
    return np.clip((acc + (1 << (OUTPUT_SHIFT - 1))) >> OUTPUT_SHIFT, -OUTPUT_MAX, OUTPUT_MAX)
