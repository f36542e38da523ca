import numpy as np

from . import twiddle
from .common import bit_reverse

LIMIT = 131071


class Saturation:
    """Per-frame, per-stage saturation flags of a batch of frames."""

    def __init__(self, frames, stages):
        self.flags = np.zeros((frames, stages), dtype=bool)

    def sat(self, stage, value):
        clipped = np.clip(value, -LIMIT, LIMIT)
        changed = clipped != value
        if changed.any():
            self.flags[:, stage] |= changed.reshape(changed.shape[0], -1).any(axis=1)
        return clipped


def round_half_even(value, bits):
    """value / 2^bits rounded to the nearest integer, ties to the even one."""
    return (value + (1 << (bits - 1)) - 1 + ((value >> bits) & 1)) >> bits


def _round(state, stage, value, shift):
    if shift:
        value = round_half_even(value, 1)
    return state.sat(stage, value)


def _cmul(state, stage, zr, zi, wr, wi):
    re = round_half_even(zr * wr - zi * wi, 15)
    im = round_half_even(zr * wi + zi * wr, 15)
    return state.sat(stage, re), state.sat(stage, im)


def transform_batch(x_re, x_im, log2_points, schedule):
    """Frames (B, N) in natural point order, all under one shift schedule.
    Returns bins (B, N) in natural order and saturation flags (B, stages)."""
    x_re = np.atleast_2d(np.asarray(x_re, dtype=np.int64))
    x_im = np.atleast_2d(np.asarray(x_im, dtype=np.int64))
    batch = x_re.shape[0]
    points = 1 << log2_points
    m = log2_points - 3
    size = 1 << m
    state = Saturation(batch, log2_points)
    shift = [(schedule >> s) & 1 for s in range(log2_points)]
    w_re, w_im = twiddle.table(log2_points)
    re = x_re.reshape(batch, size, 8).transpose(0, 2, 1).copy()
    im = x_im.reshape(batch, size, 8).transpose(0, 2, 1).copy()
    t = np.arange(size, dtype=np.int64)

    # LANE STAGES
    for j in range(m):
        span = 1 << (m - 1 - j)
        blocks = size // (2 * span)
        r5 = re.reshape(batch, 8, blocks, 2, span)
        i5 = im.reshape(batch, 8, blocks, 2, span)
        if j % 2 == 1:
            # -j on the lower half of every odd block
            rot = np.zeros((blocks, 2, span), dtype=bool)
            rot[1::2, 1, :] = True
            r5, i5 = np.where(rot, i5, r5), np.where(rot, -r5, i5)
        top_r, bot_r = r5[:, :, :, 0, :], r5[:, :, :, 1, :]
        top_i, bot_i = i5[:, :, :, 0, :], i5[:, :, :, 1, :]
        out_r = np.stack([_round(state, j, top_r + bot_r, shift[j]),
                          _round(state, j, top_r - bot_r, shift[j])], axis=3)
        out_i = np.stack([_round(state, j, top_i + bot_i, shift[j]),
                          _round(state, j, top_i - bot_i, shift[j])], axis=3)
        re, im = out_r.reshape(batch, 8, size), out_i.reshape(batch, 8, size)
        if j % 2 == 1:
            p = (j - 1) // 2
            low = m - 2 - 2 * p
            if low >= 1:
                e = ((((t >> (m - 1 - 2 * p)) & 1) + 2 * ((t >> (m - 2 - 2 * p)) & 1))
                     * (t & ((1 << low) - 1)) * (4 ** p))
                re, im = _cmul(state, j, re, im, w_re[8 * e], w_im[8 * e])

    # LANE ROTATOR
    k1 = bit_reverse(t, m)
    lane = np.arange(8, dtype=np.int64)[:, None]
    index = lane * k1[None, :]
    rr, ri = _cmul(state, m - 1, re[:, 1:], im[:, 1:], w_re[index[1:]], w_im[index[1:]])
    re = np.concatenate([re[:, :1], rr], axis=1)
    im = np.concatenate([im[:, :1], ri], axis=1)

    # CROSS-LANE STAGES
    a_r, a_i = [re[:, k] for k in range(8)], [im[:, k] for k in range(8)]
    b_r, b_i = [None] * 8, [None] * 8
    rotations = [None, (23170, -23170), 'minus_j', (-23170, -23170)]
    for k in range(4):
        b_r[k] = _round(state, m, a_r[k] + a_r[k + 4], shift[m])
        b_i[k] = _round(state, m, a_i[k] + a_i[k + 4], shift[m])
        dr = _round(state, m, a_r[k] - a_r[k + 4], shift[m])
        di = _round(state, m, a_i[k] - a_i[k + 4], shift[m])
        rotation = rotations[k]
        if rotation == 'minus_j':
            dr, di = di, -dr
        elif rotation is not None:
            dr, di = _cmul(state, m, dr, di, rotation[0], rotation[1])
        b_r[k + 4], b_i[k + 4] = dr, di
    c_r, c_i = [None] * 8, [None] * 8
    for g in (0, 4):
        for k in (0, 1):
            top, bottom = g + k, g + k + 2
            c_r[top] = _round(state, m + 1, b_r[top] + b_r[bottom], shift[m + 1])
            c_i[top] = _round(state, m + 1, b_i[top] + b_i[bottom], shift[m + 1])
            dr = _round(state, m + 1, b_r[top] - b_r[bottom], shift[m + 1])
            di = _round(state, m + 1, b_i[top] - b_i[bottom], shift[m + 1])
            if k == 1:
                dr, di = di, -dr
            c_r[bottom], c_i[bottom] = dr, di
    e_r, e_i = [None] * 8, [None] * 8
    for k in (0, 2, 4, 6):
        e_r[k] = _round(state, m + 2, c_r[k] + c_r[k + 1], shift[m + 2])
        e_i[k] = _round(state, m + 2, c_i[k] + c_i[k + 1], shift[m + 2])
        e_r[k + 1] = _round(state, m + 2, c_r[k] - c_r[k + 1], shift[m + 2])
        e_i[k + 1] = _round(state, m + 2, c_i[k] - c_i[k + 1], shift[m + 2])

    # NATURAL ORDER
    out_re = np.zeros((batch, points), dtype=np.int64)
    out_im = np.zeros((batch, points), dtype=np.int64)
    rev3 = [0, 4, 2, 6, 1, 5, 3, 7]
    for k in range(8):
        bins = size * rev3[k] + k1
        out_re[:, bins] = e_r[k]
        out_im[:, bins] = e_i[k]
    return out_re, out_im, state.flags


def transform(x_re, x_im, log2_points, schedule):
    """One frame; returns bins in natural order and per-stage saturation."""
    re, im, flags = transform_batch(x_re, x_im, log2_points, schedule)
    return re[0], im[0], flags[0]
