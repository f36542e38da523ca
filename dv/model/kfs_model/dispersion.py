from typing import NamedTuple

import numpy as np

BANDWIDTH_MHZ = 1536.0
CURVE_MAX = 65535
SCALE_MAX = 65535
ROBUST_STD = 1.4826   # MAD to standard deviation for Gaussian noise


# DELAY CURVE
def channel_frequencies(log2_points, channel_log2, centre, inverted=False,
                        bandwidth=BANDWIDTH_MHZ):
    """Sky frequency in MHz at the centre of every filterbank output channel. An
    inverted band has output channel 0 at the top."""
    channels = (1 << log2_points) // 2
    width = 1 << channel_log2
    outputs = channels // width
    baseband = (np.arange(outputs) * width + (width - 1) / 2) * bandwidth / channels
    if inverted:
        return centre + bandwidth / 2 - baseband
    return centre - bandwidth / 2 + baseband


def delay_curve(log2_points, channel_log2, centre, reference=None, inverted=False,
                top=CURVE_MAX, bandwidth=BANDWIDTH_MHZ):
    """u(o) proportional to f_o^-2 - f_ref^-2, rounded half up, with the largest
    entry equal to top. The reference defaults to the highest channel centre, which
    gives that channel u = 0, and it must not lie below it."""
    frequency = channel_frequencies(log2_points, channel_log2, centre, inverted, bandwidth)
    if reference is None:
        reference = frequency.max()
    if reference < frequency.max():
        raise ValueError('reference %.3f MHz below the highest channel at %.3f MHz'
                         % (reference, frequency.max()))
    if not 0 < top <= CURVE_MAX:
        raise ValueError('curve top %d outside 1 to %d' % (top, CURVE_MAX))
    lag = frequency ** -2.0 - reference ** -2.0
    return np.floor(lag * (top / lag.max()) + 0.5).astype(np.int64)


# TRIAL GRID
def trial_grid(curve, count, largest_delay, first=0):
    """First scale k_0 and step dk of a linear grid of count trials whose last
    trial delays the channel of the largest u by about largest_delay samples."""
    top = int(np.max(curve))
    wanted = largest_delay * 65536.0 / top
    step = max(1, int(np.floor((wanted - first) / (count - 1) + 0.5)))
    last = first + (count - 1) * step
    if first < 0 or last > SCALE_MAX:
        raise ValueError('scales %d to %d do not fit 16 bits' % (first, last))
    return first, step


def trial_scales(first, step, count):
    return first + step * np.arange(count, dtype=np.int64)


def delays(curve, scales):
    """delta(o, d) = floor((k_d.u(o) + 2^15) / 2^16) as a (trials, channels) array."""
    k = np.asarray(scales, dtype=np.int64)
    u = np.asarray(curve, dtype=np.int64)
    return (k[:, None] * u[None, :] + (1 << 15)) >> 16


# DEDISPERSION
class Series(NamedTuple):
    first: int            # output time of values[0]
    values: np.ndarray


SPANS = ('complete', 'run')


def dedisperse(y, delay_table, span='complete'):
    """x_d[t] = sum over o of y[t + delta(o, d)][o] for every trial d, where y is
    (time samples, channels) and time 0 is the run's first record.

    span='complete' gives every t from -min_o delta(o, d), the first output time
    the trial opens, to T - 1 - max_o delta(o, d), so every term lies in the run
    and no sample before it is needed. span='run' drops the times before 0."""
    if span not in SPANS:
        raise ValueError('span %s is not one of %s' % (span, ', '.join(SPANS)))
    y = np.asarray(y)
    samples, channels = y.shape
    table = np.asarray(delay_table, dtype=np.int64)
    if table.shape[1] != channels:
        raise ValueError('%d delays per trial for %d channels' % (table.shape[1], channels))
    kind = np.int64 if np.issubdtype(y.dtype, np.integer) else np.float64
    values = y.astype(kind)
    column = np.arange(channels)
    chunk = max(1, (1 << 22) // channels)
    out = []
    for lag in table:
        first = -int(lag.min()) if span == 'complete' else 0
        times = np.arange(first, samples - int(lag.max()))
        total = np.zeros(len(times), dtype=kind)
        for begin in range(0, len(times), chunk):
            rows = times[begin:begin + chunk, None] + lag[None, :]
            total[begin:begin + chunk] = values[rows, column[None, :]].sum(axis=1)
        out.append(Series(first, total))
    return out


# BOXCAR SEARCH
def boxcar(series, widths):
    """B_k[t] = sum of x[t - i] for i = 0 to 2^k - 1, k = 0 to widths - 1, on the
    times of the series, with samples before its first time taken as zero."""
    x = np.asarray(series.values)
    history = (1 << (widths - 1))
    running = np.concatenate([np.zeros(history, dtype=x.dtype), np.cumsum(x)])
    end = history + np.arange(len(x))
    return np.stack([running[end] - running[end - (1 << k)] for k in range(widths)])


def find_event(trials, widths):
    """Strongest boxcar event over every trial and width, as a dict of trial,
    width_log2, width, time (first sample of the boxcar), end and snr. The
    baseline of a trial is the median of its series and the spread 1.4826 times
    the median absolute deviation, and only boxcars that lie wholly on the
    series are scored."""
    best = None
    for d, series in enumerate(trials):
        x = np.asarray(series.values, dtype=np.float64)
        baseline = np.median(x)
        spread = ROBUST_STD * np.median(np.abs(x - baseline))
        if spread <= 0:
            continue
        sums = boxcar(Series(series.first, x), widths)
        for k in range(widths):
            width = 1 << k
            if len(x) < width:
                break
            score = (sums[k, width - 1:] - width * baseline) / (spread * np.sqrt(width))
            index = int(np.argmax(score))
            if best is None or score[index] > best['snr']:
                end = series.first + width - 1 + index
                best = {'trial': d, 'width_log2': k, 'width': width, 'time': end - width + 1,
                        'end': end, 'snr': float(score[index])}
    return best
