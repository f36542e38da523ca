import numpy as np

from . import fft, ingress, pfb, separate, stokes
from .backend import Spectrum
from .common import LANES


def histogram(x, y, zero, first, length):
    """Counts of one histogram program whose first beat is run beat first."""
    first = max(first, 0)
    counts = np.zeros((2, 256), dtype=np.int64)
    b = np.arange(length)
    beat = first + b
    keep = (b % 2 == 0) & (beat < len(zero))
    keep[keep] &= ~zero[beat[keep]]
    lane = (b // 2) % 8
    for pol, samples in enumerate((x, y)):
        values = samples[beat[keep], lane[keep]] + 128
        counts[pol] = np.bincount(values, minlength=256)
    return np.minimum(counts, 0xFFFFFFFF)


def run_front(sizes, pins, run, coefficients, time_base, stats):
    """Ingress to Stokes for one run. pins = (x, y, valid) over all pin beats.

    run: dict with 'start' (pin beat of sample 0), 'spectra' (count),
    'configs' (list of (first spectrum, config_count, cfg)) ascending.
    Yields Spectrum objects for the spectra that leave the PFB."""
    x_pins, y_pins, valid_pins = pins
    frame = sizes.frame_cycles
    count = run['spectra']
    first_beat = run['start']
    beats = count * frame
    have = max(0, min(beats, len(valid_pins) - first_beat))
    # Samples stay 8-bit and are filtered one batch of frames at a time, because
    # a full-size run of some thousand spectra needs several GB in int64.
    x = np.zeros((beats, LANES), dtype=np.int8)
    y = np.zeros((beats, LANES), dtype=np.int8)
    valid = np.zeros(beats, dtype=np.uint8)
    x[:have] = x_pins[first_beat:first_beat + have]
    y[:have] = y_pins[first_beat:first_beat + have]
    valid[:have] = valid_pins[first_beat:first_beat + have]

    # configuration of every spectrum
    cfg_of = [None] * count
    count_of = np.zeros(count, dtype=np.int64)
    loads = []
    for index, (spectrum, config_count, cfg) in enumerate(run['configs']):
        last = run['configs'][index + 1][0] if index + 1 < len(run['configs']) else count
        for s in range(spectrum, min(last, count)):
            cfg_of[s] = cfg
            count_of[s] = config_count
        if spectrum < count:
            loads.append((spectrum, cfg))

    # test source replaces the pins, before the zero fill
    source_on = np.repeat([bool(cfg_of[s]['source_enable']) for s in range(count)], frame)
    if source_on.any():
        params = [np.repeat([cfg_of[s][name] for s in range(count)], frame)
                  for name in ('source_tone_step', 'source_tone_amplitude',
                               'source_noise_amplitude')]
        sx, sy = ingress.source_samples(beats, params)
        x = np.where(source_on[:, None], sx, x).astype(np.int8)
        y = np.where(source_on[:, None], sy, y).astype(np.int8)
        valid = np.where(source_on, 3, valid)

    zero = valid != 3
    x[zero] = 0
    y[zero] = 0
    stats['zero_filled_beats'] += int(zero.sum())
    level = run['overrange_level']
    batch_limit = max(1, (1 << 21) // sizes.points)
    step = batch_limit * frame
    for lo in range(0, beats, step):
        over = (np.abs(x[lo:lo + step].astype(np.int64)) >= level).sum(axis=1) \
            + (np.abs(y[lo:lo + step].astype(np.int64)) >= level).sum(axis=1)
        stats['overrange_samples'] += int(over[~zero[lo:lo + step]].sum())
    for start_access, length in run.get('histograms', []):
        begin = max(start_access - 6 - first_beat, 0)
        window = slice(begin, begin + length)
        run.setdefault('histogram_counts', []).append(
            histogram(x[window].astype(np.int64), y[window].astype(np.int64), zero[window], 0,
                      length))
    zero_frames = zero.reshape(count, frame).any(axis=1)
    diode_on, transition = ingress.diode_states(count, loads)
    stats['spectra'] += count

    # PFB AND FFT BY BATCH
    frames_x = x.reshape(count, sizes.points)
    frames_y = y.reshape(count, sizes.points)
    s = 3
    while s < count:
        schedule = cfg_of[s]['fft_shift']
        last = s + 1
        while last < count and last - s < batch_limit and cfg_of[last]['fft_shift'] == schedule:
            last += 1
        out_x = pfb.filter_frames(frames_x[s - 3:last], coefficients)
        out_y = pfb.filter_frames(frames_y[s - 3:last], coefficients)
        z_re, z_im, flags = fft.transform_batch(out_x, out_y, sizes.log2_points, schedule)
        for index in range(last - s):
            yield _finish(s + index, z_re[index], z_im[index], flags[index], cfg_of,
                          count_of, diode_on, transition, zero_frames, first_beat, frame,
                          time_base, stats, run)
        s = last


def _finish(s, z_re, z_im, saturated, cfg_of, count_of, diode_on, transition, zero_frames,
            first_beat, frame, time_base, stats, run):
    cfg = cfg_of[s]
    xr, xi, yr, yi = separate.separate(z_re, z_im)
    values, saturated_channels = stokes.stokes(xr, xi, yr, yi, cfg['stokes_shift'])
    stats['saturation_spectra'] += int(saturated_channels > 0)
    stats['overflow_spectra'] += int(saturated.any())
    pps_count, sample_offset = time_base(first_beat + s * frame)
    tag = {'spectrum': s, 'pps_count': pps_count, 'sample_offset': sample_offset,
           'config_count': int(count_of[s]), 'diode_on': bool(diode_on[s])}
    status = {'zero_filled': bool(zero_frames[s - 3:s + 1].any()),
              'diode_transition': bool(transition[s]),
              'fft_overflow': bool(saturated.any()),
              'saturation_count': min(saturated_channels, 65535)}
    return Spectrum(s, tag, status, values, cfg, run['index'])
