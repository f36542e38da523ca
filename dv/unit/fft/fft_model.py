import math

import numpy as np

DATA_MAX = (1 << 17) - 1
LANES = 8
DEFAULT_SHIFT = 0x15554
HALF_ROOT = 23170


# TWIDDLE GENERATOR

def _fine_bits(log2_points):
    return (log2_points - 3 + 1) // 2


def _quantize(value):
    return int(math.floor(value * (1 << 17) + 0.5))


_TABLES = {}


def _tables(log2_points):
    if log2_points not in _TABLES:
        points = 1 << log2_points
        fine = _fine_bits(log2_points)
        coarse_entries = (1 << (log2_points - 3 - fine)) + 1
        angles_coarse = [2 * math.pi * a * (1 << fine) / points for a in range(coarse_entries)]
        angles_fine = [2 * math.pi * b / points for b in range(1 << fine)]
        _TABLES[log2_points] = (
            np.array([_quantize(math.cos(x)) for x in angles_coarse], dtype=np.int64),
            np.array([_quantize(math.sin(x)) for x in angles_coarse], dtype=np.int64),
            np.array([_quantize(math.cos(x)) for x in angles_fine], dtype=np.int64),
            np.array([_quantize(math.sin(x)) for x in angles_fine], dtype=np.int64),
        )
    return _TABLES[log2_points]


def twiddle(log2_points, index):
    """W_N^k as (re, im) integer arrays in Q1.15."""
    index = np.asarray(index, dtype=np.int64)
    points = 1 << log2_points
    fine = _fine_bits(log2_points)
    coarse_cos, coarse_sin, fine_cos, fine_sin = _tables(log2_points)
    octant = index >> (log2_points - 3)
    offset = index & (points // 8 - 1)
    folded = np.where(octant & 1, points // 8 - offset, offset)
    a = folded >> fine
    b = folded & ((1 << fine) - 1)
    c = np.minimum((coarse_cos[a] * fine_cos[b] - coarse_sin[a] * fine_sin[b] + (1 << 18)) >> 19, 32767)
    s = np.minimum((coarse_sin[a] * fine_cos[b] + coarse_cos[a] * fine_sin[b] + (1 << 18)) >> 19, 32767)
    cos_choice = [c, s, -s, -c, -c, -s, s, c]
    sin_choice = [s, c, c, s, -s, -c, -c, -s]
    cos_value = np.choose(octant, cos_choice)
    sin_value = np.choose(octant, sin_choice)
    return cos_value, -sin_value


# ARITHMETIC

def _round_half_even(value, bits):
    """value / 2^bits rounded to the nearest integer, ties to the even one."""
    quotient = value >> bits
    remainder = value - (quotient << bits)
    half = 1 << (bits - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


def _round(value, shift):
    if shift:
        value = _round_half_even(value, 1)
    over = np.abs(value) > DATA_MAX
    return np.clip(value, -DATA_MAX, DATA_MAX), over


def _butterfly(a_re, a_im, b_re, b_im, shift):
    sum_re, o1 = _round(a_re + b_re, shift)
    sum_im, o2 = _round(a_im + b_im, shift)
    dif_re, o3 = _round(a_re - b_re, shift)
    dif_im, o4 = _round(a_im - b_im, shift)
    over = o1 | o2 | o3 | o4
    return sum_re, sum_im, dif_re, dif_im, over


def _cmul(z_re, z_im, w_re, w_im):
    re = _round_half_even(z_re * w_re - z_im * w_im, 15)
    im = _round_half_even(z_re * w_im + z_im * w_re, 15)
    over = (np.abs(re) > DATA_MAX) | (np.abs(im) > DATA_MAX)
    return np.clip(re, -DATA_MAX, DATA_MAX), np.clip(im, -DATA_MAX, DATA_MAX), over


def _minus_j(re, im):
    return im, -re


def _reverse(value, bits):
    value = np.asarray(value)
    result = np.zeros_like(value)
    for i in range(bits):
        result |= ((value >> i) & 1) << (bits - 1 - i)
    return result


def _frame_any(over):
    """Collapse a per-point flag array to one flag per frame (axis 0)."""
    return over.reshape(over.shape[0], -1).any(axis=1)


# FFT

def fft_frames(x_re, x_im, shifts, log2_points):
    """Transform frames.

    x_re, x_im: (F, N) integer arrays of input points, |value| <= 131071.
    shifts: F schedule words (bit s shifts stage s).
    Returns (out_re, out_im, overflow): out arrays (F, N) in output stream order
    (index 8t+l holds the value on lane l at frame cycle t, which is bin
    rev(8t+l)), overflow (F, L) bool per stage.
    """
    m = log2_points - 3
    points_per_lane = 1 << m
    frames = x_re.shape[0]
    shifts = np.asarray(shifts, dtype=np.int64)
    overflow = np.zeros((frames, log2_points), dtype=bool)

    def shift_bit(stage):
        return ((shifts >> stage) & 1).astype(bool)

    # lane arrays (F, lane, t)
    re = np.asarray(x_re, dtype=np.int64).reshape(frames, points_per_lane, LANES).transpose(0, 2, 1).copy()
    im = np.asarray(x_im, dtype=np.int64).reshape(frames, points_per_lane, LANES).transpose(0, 2, 1).copy()
    t = np.arange(points_per_lane)

    for j in range(m):
        span = 1 << (m - 1 - j)
        if j % 2 == 1:
            rotate = (((t >> (m - j)) & 1) == 1) & (((t >> (m - 1 - j)) & 1) == 1)
            new_re = np.where(rotate, im, re)
            new_im = np.where(rotate, -re, im)
            re, im = new_re, new_im
        shape = (frames, LANES, points_per_lane // (2 * span), 2, span)
        r = re.reshape(shape)
        i = im.reshape(shape)
        out_re = np.empty_like(r)
        out_im = np.empty_like(i)
        stage_shift = shift_bit(j)
        stage_over = np.zeros(frames, dtype=bool)
        for f in range(frames):
            s_re, s_im, d_re, d_im, over = _butterfly(r[f, :, :, 0, :], i[f, :, :, 0, :],
                                                      r[f, :, :, 1, :], i[f, :, :, 1, :],
                                                      bool(stage_shift[f]))
            out_re[f, :, :, 0, :] = s_re
            out_im[f, :, :, 0, :] = s_im
            out_re[f, :, :, 1, :] = d_re
            out_im[f, :, :, 1, :] = d_im
            stage_over[f] = over.any()
        re = out_re.reshape(frames, LANES, points_per_lane)
        im = out_im.reshape(frames, LANES, points_per_lane)
        overflow[:, j] |= stage_over

        p = (j - 1) // 2
        if j % 2 == 1 and m - 2 - 2 * p >= 1:
            b1 = (t >> (m - 1 - 2 * p)) & 1
            b2 = (t >> (m - 2 - 2 * p)) & 1
            exponent = (b1 + 2 * b2) * (t & ((1 << (m - 2 - 2 * p)) - 1)) * (4 ** p)
            w_re, w_im = twiddle(log2_points, 8 * exponent)
            re, im, over = _cmul(re, im, w_re[None, None, :], w_im[None, None, :])
            overflow[:, j] |= _frame_any(over)

    # lane rotator
    k1 = _reverse(t, m)
    for lane in range(1, LANES):
        w_re, w_im = twiddle(log2_points, lane * k1)
        r, i, over = _cmul(re[:, lane, :], im[:, lane, :], w_re[None, :], w_im[None, :])
        re[:, lane, :] = r
        im[:, lane, :] = i
        overflow[:, m - 1] |= _frame_any(over)

    # cross-lane stages, arrays indexed [F, lane, t]
    a_re = [re[:, lane, :] for lane in range(LANES)]
    a_im = [im[:, lane, :] for lane in range(LANES)]

    def stage(pairs, stage_number, rotations):
        nonlocal a_re, a_im
        b_re = [None] * LANES
        b_im = [None] * LANES
        stage_shift = shift_bit(stage_number)
        for top, bottom in pairs:
            results = [_butterfly(a_re[top][f], a_im[top][f], a_re[bottom][f], a_im[bottom][f],
                                  bool(stage_shift[f])) for f in range(frames)]
            b_re[top] = np.stack([res[0] for res in results])
            b_im[top] = np.stack([res[1] for res in results])
            b_re[bottom] = np.stack([res[2] for res in results])
            b_im[bottom] = np.stack([res[3] for res in results])
            overflow[:, stage_number] |= np.array([res[4].any() for res in results])
        for lane, kind in rotations.items():
            if kind == "minus_j":
                b_re[lane], b_im[lane] = _minus_j(b_re[lane], b_im[lane])
            else:
                w_re, w_im = kind
                b_re[lane], b_im[lane], over = _cmul(b_re[lane], b_im[lane], w_re, w_im)
                overflow[:, stage_number] |= _frame_any(over)
        a_re, a_im = b_re, b_im

    stage([(0, 4), (1, 5), (2, 6), (3, 7)], m,
          {5: (HALF_ROOT, -HALF_ROOT), 6: "minus_j", 7: (-HALF_ROOT, -HALF_ROOT)})
    stage([(0, 2), (1, 3), (4, 6), (5, 7)], m + 1, {3: "minus_j", 7: "minus_j"})
    stage([(0, 1), (2, 3), (4, 5), (6, 7)], m + 2, {})

    out_re = np.stack(a_re, axis=2).reshape(frames, -1)  # (F, t, lane) flattened
    out_im = np.stack(a_im, axis=2).reshape(frames, -1)
    return out_re, out_im, overflow


def output_bins(log2_points):
    """Bin number carried at each output stream index 8t+l."""
    return _reverse(np.arange(1 << log2_points), log2_points)


def latency(log2_points):
    m = log2_points - 3
    return (1 << m) + m + 3 * ((m - 1) // 2) + 10


def shift_count(shift, log2_points):
    return bin(shift & ((1 << log2_points) - 1)).count("1")
