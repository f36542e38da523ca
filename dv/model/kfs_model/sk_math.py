import numpy as np

S2_W = 28
S2_MAX = (1 << S2_W) - 1
T_OPEN_HI = 65535
CLAMP = 1 << 38


def s2_term(power, s2_shift):
    power = np.asarray(power, dtype=np.int64)
    square = power * power
    if s2_shift == 0:
        return square
    return (square + (1 << (s2_shift - 1))) >> s2_shift


def s2_shift_min(m):
    return int(np.ceil(np.log2(m))) + 4


def flag_polarization(s1, s2, m, s2_shift, t_lo, t_hi):
    """Kurtosis test of one polarization for arrays of S1 and S2."""
    s1 = np.asarray(s1, dtype=np.int64)
    s2 = np.asarray(s2, dtype=np.int64)
    bits = np.zeros_like(s1)
    remaining = s1.copy()
    for _ in range(25):
        nonzero = remaining > 0
        bits += nonzero
        remaining >>= 1
    e = bits - 16
    mantissa = np.where(e > 0, s1 >> np.maximum(e, 0), s1 << np.maximum(-e, 0))
    q = (mantissa * mantissa) >> 16
    v = m * s2
    d = s2_shift - 4 - 2 * e
    # compare V.2^d with T.q exactly, clamping the left side like the hardware
    d_pos = np.maximum(d, 0)
    big = v >= (CLAMP >> np.minimum(d_pos, 38))
    left = np.where(big, CLAMP, v << np.minimum(d_pos, 38))
    left = np.where(d < 0, v, left)
    scale = np.maximum(-d, 0)

    def right(t):
        return (np.int64(t) * q) << scale

    high = (t_hi != T_OPEN_HI) & (left > right(t_hi))
    low = left < right(t_lo)
    return (high | low) & (s1 != 0)


_THRESHOLD_CACHE = {}


def thresholds(false_alarm, m, rows=1 << 20, chunk=1 << 14):
    key = (false_alarm, m, rows)
    if key in _THRESHOLD_CACHE:
        return _THRESHOLD_CACHE[key]
    p_pol = 1.0 - np.sqrt(1.0 - false_alarm)
    rng = np.random.default_rng(20260)
    sk = np.empty(rows)
    for first in range(0, rows, chunk):
        power = rng.standard_exponential((min(chunk, rows - first), m))
        s1 = power.sum(axis=1)
        s2 = (power * power).sum(axis=1)
        sk[first:first + len(s1)] = (m + 1) / (m - 1) * (m * s2 / s1 ** 2 - 1)
    sk_lo = np.quantile(sk, p_pol / 2)
    sk_hi = np.quantile(sk, 1 - p_pol / 2)
    r_lo = 1 + sk_lo * (m - 1) / (m + 1)
    r_hi = 1 + sk_hi * (m - 1) / (m + 1)
    result = (max(0, int(round(4096 * r_lo))), min(65534, int(round(4096 * r_hi))))
    _THRESHOLD_CACHE[key] = result
    return result
