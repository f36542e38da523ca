import numpy as np


def _scale(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def stokes(x_re, x_im, y_re, y_im, shift):
    """Returns (channels, 4) int64 XX, YY, Re XY, Im XY and the saturated-channel count."""
    x_re, x_im, y_re, y_im = (np.asarray(v, dtype=np.int64) for v in (x_re, x_im, y_re, y_im))
    raw = [
        _scale(x_re * x_re + x_im * x_im, shift),
        _scale(y_re * y_re + y_im * y_im, shift),
        _scale(x_re * y_re + x_im * y_im, shift),
        _scale(x_im * y_re - x_re * y_im, shift),
    ]
    limits = [(0, 65535), (0, 65535), (-32768, 32767), (-32768, 32767)]
    out = np.stack([np.clip(v, lo, hi) for v, (lo, hi) in zip(raw, limits)], axis=-1)
    saturated = np.any(out != np.stack(raw, axis=-1), axis=-1)
    return out, int(saturated.sum())
