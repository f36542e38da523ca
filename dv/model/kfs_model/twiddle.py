import math

import numpy as np

_CACHE = {}


def _round(x):
    return np.floor(x + 0.5).astype(np.int64)


def table(log2_points):
    """W_N^k for every k as (re, im) int64 arrays, by the coarse-fine rule."""
    if log2_points in _CACHE:
        return _CACHE[log2_points]
    points = 1 << log2_points
    fine_bits = math.ceil((log2_points - 3) / 2)
    coarse_count = (1 << (log2_points - 3 - fine_bits)) + 1
    a = np.arange(coarse_count, dtype=np.float64)
    b = np.arange(1 << fine_bits, dtype=np.float64)
    cc = _round(2.0 ** 17 * np.cos(2 * np.pi * a * 2 ** fine_bits / points))
    cs = _round(2.0 ** 17 * np.sin(2 * np.pi * a * 2 ** fine_bits / points))
    fc = _round(2.0 ** 17 * np.cos(2 * np.pi * b / points))
    fs = _round(2.0 ** 17 * np.sin(2 * np.pi * b / points))

    k = np.arange(points, dtype=np.int64)
    octant = k >> (log2_points - 3)
    offset = k & (points // 8 - 1)
    folded = np.where(octant & 1, points // 8 - offset, offset)
    ia, ib = folded >> fine_bits, folded & ((1 << fine_bits) - 1)
    c = np.minimum((cc[ia] * fc[ib] - cs[ia] * fs[ib] + (1 << 18)) >> 19, 32767)
    s = np.minimum((cs[ia] * fc[ib] + cc[ia] * fs[ib] + (1 << 18)) >> 19, 32767)
    cos_sel = [c, s, -s, -c, -c, -s, s, c]
    sin_sel = [s, c, c, s, -s, -c, -c, -s]
    cos = np.choose(octant, cos_sel)
    sin = np.choose(octant, sin_sel)
    _CACHE[log2_points] = (cos, -sin)
    return _CACHE[log2_points]
