#!/usr/bin/env python3
import os
import sys
import traceback

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..'))
sys.path.insert(0, os.path.join(HERE, '..', '..', '..', 'scripts'))

import gen_coefficients  # noqa: E402
from kfs_model import (backend, config, direct, fft, floatref, ingress, pfb, records,  # noqa: E402
                       separate, sk_math, stokes, twiddle)

TESTS = []


def test(function):
    TESTS.append(function)
    return function


def check(condition, message):
    if not condition:
        raise AssertionError(message)


# TWIDDLE
@test
def twiddle_within_one_lsb():
    for size in range(10, 18):
        re, im = twiddle.table(size)
        k = np.arange(1 << size)
        angle = 2 * np.pi * k / (1 << size)
        check(np.abs(re - 32768 * np.cos(angle)).max() <= 1.0, 'cos beyond 1 LSB at %d' % size)
        check(np.abs(im + 32768 * np.sin(angle)).max() <= 1.0, 'sin beyond 1 LSB at %d' % size)
        check(re[0] == 32767 and im[0] == 0, 'clamp at +1.0')
        check(np.abs(re).max() <= 32767 and np.abs(im).max() <= 32767, 'range')


# FFT
@test
def fft_against_numpy():
    rng = np.random.default_rng(3)
    for size in (10, 11, 12, 13):
        points = 1 << size
        xr = np.round(rng.standard_normal(points) * 8500).astype(np.int64)
        xi = np.round(rng.standard_normal(points) * 8500).astype(np.int64)
        re, im, saturated = fft.transform(xr, xi, size, config.DEFAULT_FFT_SHIFT)
        shifts = bin(config.DEFAULT_FFT_SHIFT & (points - 1)).count('1')
        reference = np.fft.fft(xr + 1j * xi) / 2 ** shifts
        error = floatref.normalized_error_db(np.concatenate([re, im]),
                                             np.concatenate([reference.real, reference.imag]))
        check(error < -70, 'FFT error %.1f dB at %d' % (error, size))
        check(not saturated.any(), 'unexpected saturation')


@test
def fft_tone_bins():
    for size in (10, 11):
        points = 1 << size
        for k in (0, 1, 37, points // 2, points - 1):
            n = np.arange(points)
            xr = np.round(20000 * np.cos(2 * np.pi * k * n / points)).astype(np.int64)
            xi = np.round(20000 * np.sin(2 * np.pi * k * n / points)).astype(np.int64)
            re, im, _ = fft.transform(xr, xi, size, 0x1FFFF)
            power = re.astype(float) ** 2 + im.astype(float) ** 2
            check(int(np.argmax(power)) == k, 'tone %d lands in bin %d' % (k, np.argmax(power)))


@test
def fft_square_wave_saturates_symmetric():
    size = 10
    points = 1 << size
    square = np.where((np.arange(points) // 64) % 2 == 0, 131071, -131071)
    re, im, saturated = fft.transform(square, square, size, 0)
    check(saturated.any(), 'full-scale square wave must saturate with no shifts')
    check(re.min() >= -131071 and im.min() >= -131071, 'saturation must be symmetric')


# PFB
@test
def pfb_against_float():
    size = 10
    points = 1 << size
    rng = np.random.default_rng(4)
    frames = rng.integers(-128, 128, (8, points))
    coefficients = gen_coefficients.stored_half(size)
    out = pfb.filter_frames(frames, coefficients)
    full = np.concatenate([coefficients, coefficients[::-1]]).astype(float) / 2 ** 17
    reference = floatref.pfb(frames.astype(float), full) * 2 ** 9
    check(np.abs(out - reference).max() <= 0.5 + 1e-9, 'PFB rounding beyond half an LSB')
    # SciPy's window uses 0.14128 for the third term, so allow its 2^-16 difference
    proto = floatref.prototype(size) * 2 ** 17
    stored = np.concatenate([coefficients, coefficients[::-1]])
    check(np.abs(stored - np.clip(proto, -131071, 131071)).max() <= 2.5,
          'coefficients differ from the SciPy prototype')
    check(np.array_equal(stored, stored[::-1]), 'prototype symmetry')


@test
def pfb_warm_up_and_order():
    size = 10
    points = 1 << size
    frames = np.zeros((5, points), dtype=np.int64)
    frames[4, 5] = 100
    coefficients = np.arange(2 * points) % 1000
    out = pfb.filter_frames(frames, coefficients)
    check(out.shape == (2, points), 'spectra 3 and 4 only')
    full = np.concatenate([coefficients, coefficients[::-1]])
    expect = (full[3 * points + 5] * 100 + 128) >> 8
    check(out[1, 5] == expect, 'tap 3 applies to the newest frame')


# SEPARATION
@test
def separation_rounding_rules():
    points = 16
    z_re = np.zeros(points, dtype=np.int64)
    z_im = np.zeros(points, dtype=np.int64)
    z_re[1], z_re[points - 1] = 2, 1     # x.re sum 3 -> 2
    z_re[2], z_re[points - 2] = 3, 2     # 5 -> 2
    z_re[3], z_re[points - 3] = -2, -1   # -3 -> -2
    z_re[4], z_re[points - 4] = -1, 0    # -1 -> 0
    z_re[0], z_im[0] = 7, -9
    xr, xi, yr, yi = separate.separate(z_re, z_im)
    check(list(xr[1:5]) == [2, 2, -2, 0], 'round half to even %s' % list(xr[1:5]))
    check((xr[0], xi[0], yr[0], yi[0]) == (7, 0, -9, 0), 'bin 0 is its own partner')


@test
def separation_matches_two_real_transforms():
    size = 10
    points = 1 << size
    rng = np.random.default_rng(5)
    a = np.round(rng.standard_normal(points) * 8500).astype(np.int64)
    b = np.round(rng.standard_normal(points) * 8500).astype(np.int64)
    re, im, _ = fft.transform(a, b, size, config.DEFAULT_FFT_SHIFT)
    xr, xi, yr, yi = separate.separate(re, im)
    shifts = bin(config.DEFAULT_FFT_SHIFT & (points - 1)).count('1')
    fa = np.fft.fft(a)[:points // 2] / 2 ** shifts
    fb = np.fft.fft(b)[:points // 2] / 2 ** shifts
    check(floatref.normalized_error_db(np.concatenate([xr, xi]), np.concatenate([fa.real, fa.imag])) < -60, 'X')
    check(floatref.normalized_error_db(np.concatenate([yr, yi]), np.concatenate([fb.real, fb.imag])) < -60, 'Y')


@test
def separation_x_only_tone():
    size = 12
    points = 1 << size
    n = np.arange(points * 5)
    x = np.clip(np.round(100 * np.cos(2 * np.pi * 0.1 * n)), -128, 127)
    y = np.zeros_like(x)
    cfg = config.make(fft_shift=0x1FFFF)
    _, parts, overflow = direct.front(size, x, y, cfg, gen_coefficients.stored_half(size),
                                      keep_separated=True)
    check(not overflow.any(), 'tone must not clip in the FFT')
    xr, xi, yr, yi = (np.asarray(p, dtype=float) for p in parts[-1])
    channel = int(round(0.1 * points))
    ratio = 10 * np.log10((yr[channel] ** 2 + yi[channel] ** 2 + 1e-30) /
                          (xr[channel] ** 2 + xi[channel] ** 2))
    check(ratio < -80, 'Y at the tone channel only %.1f dB down' % ratio)


# STOKES
@test
def stokes_rounding_and_saturation():
    values, count = stokes.stokes(np.array([1, 300]), np.array([0, 300]), np.array([-3, 300]),
                                  np.array([0, -300]), 1)
    # channel 0: xx = 1 -> (1+1)>>1 = 1, xy_re = -3 -> -1 (floor of -1)
    check(values[0, 0] == 1 and values[0, 2] == -1, 'rounding %s' % values[0])
    check(values[1, 0] == 65535 and count == 1, 'saturation')


# INGRESS
@test
def lfsr_matches_direct_steps():
    beats = 5
    u = ingress.lfsr_bytes(beats)
    for k in (0, 7, 15):
        state = (19088743 * (k + 1)) % (1 << 31)
        for beat in range(beats):
            for _ in range(8):
                state = ((state << 1) | (((state >> 30) ^ (state >> 27)) & 1)) % (1 << 31)
            low = state & 0xFF
            check(u[beat, k] == (low - 256 if low >= 128 else low), 'LFSR %d beat %d' % (k, beat))


@test
def source_tone_is_symmetric():
    beats = 64
    step = 1 << 26  # 64 samples per turn
    params = (np.full(beats, step), np.full(beats, 100), np.zeros(beats, dtype=np.int64))
    sx, sy = ingress.source_samples(beats, params)
    check(np.array_equal(sx, sy), 'X and Y carry the same tone without noise')
    samples = sx.reshape(-1)
    check(abs(samples.max() - 100) <= 1 and abs(samples.min() + 100) <= 1, 'amplitude')
    check(abs(int(samples[:64].sum())) <= 2, 'tone is symmetric')


@test
def diode_transitions():
    cfg = config.make(diode_enable=1, diode_period=10, diode_on=4, diode_settle=1)
    on, transition = ingress.diode_states(30, [(0, cfg)])
    check(list(on[:10]) == [True] * 4 + [False] * 6, 'on pattern')
    check(list(np.nonzero(transition)[0][:8]) == [0, 1, 2, 3, 4, 5, 6, 7], 'transitions at 0 and 4')


# SK
@test
def kurtosis_test_exact():
    rng = np.random.default_rng(6)
    m, shift, t_lo, t_hi = 64, 10, 6190, 12181
    s1 = rng.integers(1, 1 << 24, 4000)
    s2 = rng.integers(0, 1 << 28, 4000)
    flags = sk_math.flag_polarization(s1, s2, m, shift, t_lo, t_hi)
    for a, b, f in zip(s1, s2, flags):
        a, b = int(a), int(b)
        e = a.bit_length() - 16
        mantissa = a >> e if e > 0 else a << -e
        q = (mantissa * mantissa) >> 16
        left = m * b * 2 ** (shift + 12 + 32)
        right = q * 2 ** (16 + 2 * e + 32)
        expect = left > t_hi * right or left < t_lo * right
        check(bool(f) == expect, 'flag of S1 %d S2 %d' % (a, b))
    check(not sk_math.flag_polarization(np.array([0]), np.array([5]), m, shift, t_lo, t_hi)[0],
          'S1 = 0 never flags')
    open_flags = sk_math.flag_polarization(s1, s2, m, shift, 0, 65535)
    check(not open_flags.any(), 'open thresholds never flag')


@test
def sk_integrator_count_invariant():
    channels = 512
    unit = backend.SkIntegrator(channels)
    cfg = config.make(sk_m=16, integ_length=64, sk_t_lo=3000, sk_t_hi=20000)
    rng = np.random.default_rng(7)
    for s in range(3, 3 + 64 * 4):
        values = np.zeros((channels, 4), dtype=np.int64)
        values[:, 0] = rng.exponential(500, channels).astype(np.int64)
        values[:, 1] = rng.exponential(500, channels).astype(np.int64)
        values[:, 3] = 1
        taint = s in (70, 71)
        spectrum = backend.Spectrum(s, {'spectrum': s, 'pps_count': 0, 'sample_offset': 0,
                                        'config_count': 1, 'diode_on': False},
                                    {'zero_filled': taint, 'diode_transition': False,
                                     'fft_overflow': False, 'saturation_count': 0},
                                    values, cfg, 0)
        if s == 3:
            unit.restart(spectrum)
        unit.process(spectrum)
    check(len(unit.records) >= 2, 'records made')
    for record in unit.records:
        payload = np.frombuffer(record['payload'], dtype=np.uint8).reshape(channels, 18)
        im = payload[:, 12:16].copy().view(np.int32).reshape(-1)
        flags = payload[:, 16:18].copy().view(np.uint16).reshape(-1)
        blanked = [(w >> 17) for w in record['header']['block_words']]
        blanked_per_channel = np.repeat(blanked, channels // 16)
        check(np.array_equal(im, 64 - 16 * (flags + blanked_per_channel)), 'count invariant')
    check(unit.records[0]['first_spectrum'] == 3, 'first record base is the restart spectrum')


# RECORDS
@test
def header_layout():
    data = records.make_record(records.TYPE_INTEGRATOR, {'first_spectrum': 0x123456789AB}, b'\0' * 16)
    check(len(data) == 144, 'length')
    check(data[0] == 0 and data[1] == 1 and data[2:4] == bytes([0x46, 0x4B]), 'word 0')
    check(int.from_bytes(data[4:8], 'little') == 144, 'length word')
    check(int.from_bytes(data[8:12], 'little') == 0x456789AB, 'spectrum low word')
    fields = records.unpack_header(data)
    check(fields['first_spectrum_hi'] == 0x123, 'spectrum high half')


@test
def filterbank_packing():
    values = np.arange(40) % 4
    packed = backend.pack_values(values, 2)
    check(len(packed) == 16, 'one beat')
    check(packed[0] == (0 | 1 << 2 | 2 << 4 | 3 << 6), 'channel 0 in the lowest bits')


# SCHEDULE, FILTERBANK AND CONTROL
def _spectrum(number, values, cfg, config_count=1, zero_filled=False):
    return backend.Spectrum(number, {'spectrum': number, 'pps_count': 0, 'sample_offset': 0,
                                     'config_count': config_count, 'diode_on': False},
                            {'zero_filled': zero_filled, 'diode_transition': False,
                             'fft_overflow': False, 'saturation_count': 0}, values, cfg, 0)


@test
def schedule_restart_aborts_open_record():
    channels = 512
    unit = backend.SkIntegrator(channels)
    cfg = config.make(sk_m=16, integ_length=64)
    values = np.ones((channels, 4), dtype=np.int64)
    # record 0 (base 3) closes at spectrum 143; a restart at 100 leaves record 0 open
    for s in range(3, 100):
        spectrum = _spectrum(s, values, cfg)
        if s == 3:
            unit.restart(spectrum)
        unit.process(spectrum)
    new_cfg = config.make(sk_m=32, integ_length=128)
    for s in range(100, 400):
        spectrum = _spectrum(s, values, new_cfg, config_count=2)
        if s == 100:
            unit.restart(spectrum)
        unit.process(spectrum)
    kinds = [(r['kind'], r['first_spectrum']) for r in unit.records]
    check(kinds[0] == ('abort', 3), 'record 0 aborted at the restart: %s' % kinds[:3])
    bases = [b for k, b in kinds if k == 'record']
    check(bases == [100], 'record of the new set at 100 only (228 closes at 508): %s' % bases)
    record = [r for r in unit.records if r['kind'] == 'record'][0]
    check(record['header']['spectra'] == 128 and record['header']['flags']['restart'],
          'header of the first record after the restart')
    payload = np.frombuffer(record['payload'], dtype=np.uint8).reshape(channels, 18)
    xx = payload[:, 0:4].copy().view(np.uint32).reshape(-1)
    check(np.all(xx == 128), 'every channel integrates exactly L spectra')


def _ring0_items(length, m, end, restart=False, stopped=True):
    """Ring 0 items of a schedule started at spectrum 3 and ended after spectrum end,
    by a restart at end + 1 or by a stop."""
    channels = 512
    unit = backend.SkIntegrator(channels)
    cfg = config.make(sk_m=m, integ_length=length)
    values = np.ones((channels, 4), dtype=np.int64)
    for s in range(3, end + 1):
        spectrum = _spectrum(s, values, cfg)
        if s == 3:
            unit.restart(spectrum)
        unit.process(spectrum)
    if restart:
        spectrum = _spectrum(end + 1, values, cfg, config_count=2)
        unit.restart(spectrum)
        unit.process(spectrum)
        unit.records = [r for r in unit.records if r['run'] == 0]
    else:
        unit.end_segment(stopped=stopped)
    return [(r['kind'], r['first_spectrum'], r.get('before_dump', False)) for r in unit.records]


@test
def schedule_complete_record_lost_before_dump():
    # L = M = 64 from spectrum 3: record 3 is complete after 127 and dumps from 131,
    # record 67 is complete after 191 and dumps from 195
    lost_3 = [('abort', 3, True)]
    open_3 = [('abort', 3, False)]
    lost_67 = [('record', 3, False), ('abort', 67, True)]
    open_67 = [('record', 3, False), ('abort', 67, False)]
    commits = {127: [], 128: lost_3, 131: lost_3, 132: open_3,
               191: open_3, 192: lost_67, 195: lost_67, 196: open_67}
    for a, expected in commits.items():
        items = _ring0_items(64, 64, a - 1, restart=True)
        check(items == expected, 'commit at %d: %s, expected %s' % (a, items, expected))
    stops = {126: [], 127: lost_3, 130: lost_3, 131: open_3,
             190: open_3, 191: lost_67, 194: lost_67, 195: open_67}
    for last, expected in stops.items():
        items = _ring0_items(64, 64, last)
        check(items == expected, 'stop after %d: %s, expected %s' % (last, items, expected))
    items = _ring0_items(64, 64, 192, stopped=False)
    check(items == [('record', 3, False)], 'a reset sends no refused record: %s' % items)
    # L > M: record 3 opens at 83 before it is complete at 127, and closes at 143
    items = _ring0_items(64, 16, 130)
    check(items == open_3, 'L > M, stop during the dump: %s' % items)
    items = _ring0_items(64, 16, 145)
    check(items == [('record', 3, False)], 'L > M, stop between records: %s' % items)


@test
def chain_counts_record_lost_before_dump():
    from kfs_model import chain, scenario

    def drop_counts(result):
        return [(r['first_spectrum'], records.unpack_header(r['data'])['drop_count'])
                for r in result.records[0]]

    def case(stop_spectrum, arm=None):
        p = scenario.Scenario()
        p.seed(5)
        p.noise(rms=20)
        p.configure(0, integ_length=64, sk_m=64, sk_s2_shift=10)
        p.start(100)
        if arm is not None:
            p.at_spectrum(170, 30, 'arm', arm, sk_t_hi=20000)
        p.at_spectrum(stop_spectrum, 40, 'stop')
        p.start(100 + (stop_spectrum + 12) * p.frame_cycles)
        p.at_spectrum(193, 40, 'stop', run=1)
        p.run(100 + (stop_spectrum + 250) * p.frame_cycles)
        return chain.run_case(p.build())

    # the commit at 194 loses record 67, and record 194 of the new set carries the
    # count. The stop after 383 loses record 258, counted in record 3 of run 1.
    result = case(383, arm=194)
    counts = drop_counts(result)
    check(counts == [(3, 0), (194, 1), (3, 1)], 'commit form, drop counts %s' % counts)
    # run 1 stops after 193 and loses its record 67 too
    check(result.stats['STAT_DROPPED0'] == 3, 'STAT_DROPPED0 %r' % (result.stats['STAT_DROPPED0'],))
    # the stop after 193 loses record 67, and record 3 of the next run carries the count
    result = case(193)
    counts = drop_counts(result)
    check(counts == [(3, 0), (3, 1)], 'stop form, drop counts %s' % counts)
    check(result.stats['STAT_DROPPED0'] == 2, 'STAT_DROPPED0 %r' % (result.stats['STAT_DROPPED0'],))


@test
def mask_reaches_filterbank_after_first_release():
    channels = 512
    unit = backend.SkIntegrator(channels)
    cfg = config.make(sk_m=16, integ_length=64, sk_t_lo=0, sk_t_hi=4200)
    rng = np.random.default_rng(9)
    masks = {}
    for s in range(3, 40):
        values = np.zeros((channels, 4), dtype=np.int64)
        values[:, 0] = rng.exponential(500, channels).astype(np.int64)
        values[:, 1] = 500
        values[0, 0] = 60000 if s % 5 == 0 else 10  # bursty channel 0
        spectrum = _spectrum(s, values, cfg)
        if s == 3:
            unit.restart(spectrum)
        masks[s] = unit.process(spectrum)
    check(not masks[18].any(), 'no mask before the first release of block 0')
    check(masks[19][0], 'bursty channel masked from the release pass at spectrum 19')
    check(not masks[19][channels // 16:].any(), 'other blocks still in lead-in or unreleased')


@test
def filterbank_arithmetic():
    channels = 512
    fb = backend.Filterbank(channels)
    for index in range(channels):
        fb.set_entry(index, 3 | (((-2) & 0xFF) << 16))
    cfg = config.make(fb_enable=1, fb_channel_log2=1, fb_time_sum=2, fb_bits=1, fb_shift=4)
    values = np.zeros((channels, 4), dtype=np.int64)
    values[:, 0] = np.arange(channels) % 7
    values[:, 1] = 3
    mask = np.zeros(channels, dtype=bool)
    mask[1] = True
    for s in (3, 4, 5):
        spectrum = _spectrum(s, values, cfg)
        if s == 3:
            fb.restart(spectrum)
        fb.process(spectrum, mask)
    check(len(fb.records) == 1, 'one record per S spectra')
    record = fb.records[0]
    power = values[:, 0] + values[:, 1]
    power[1] = 0
    u = (power.reshape(-1, 2).sum(axis=1) + 1) >> 1
    expect = np.clip(((2 * u * 3 + 8) >> 4) - 2, 0, 15)
    got = np.frombuffer(record['payload'], dtype=np.uint8)
    unpacked = np.stack([got & 15, got >> 4], axis=1).reshape(-1)[:channels // 2]
    check(np.array_equal(unpacked, expect), 'filterbank output values')
    check(record['header']['masked_channels'] == 2, 'masked channels counted per spectrum')
    check(record['header']['format'] == (1 << 8) | (1 << 2) | 1, 'format word')


@test
def pps_time_base():
    from kfs_model import pps
    period = 1000
    edges = list(range(100, 10000, period))
    base = pps.PpsChecker(edges, [(5, 'period', period), (5, 'tolerance', 2)], [], 10000)
    # edge 101 is the reference, 1101 the first good edge, 2101 the second and accepted
    check(base.accepted[0] == (2101, 1), 'second good edge is the first accepted')
    count, offset = base(2101 + 2500)
    check((count, offset) == (3, 8 * 500), 'count and offset at a later beat')
    check(not base.missing and not base.doubled, 'regular edges give no fault')


@test
def pps_missing_and_doubled():
    from kfs_model import pps
    period, tolerance = 1000, 3
    # edges 3100 and 4100 are missing, 5600 is doubled and 6102 is late but good
    edges = [100, 1100, 2100, 5099, 5600, 6102, 7103]
    base = pps.PpsChecker(edges, [(5, 'period', period), (5, 'tolerance', tolerance)], [],
                          8000)
    check(base.missing == [3104, 4104], 'missing decisions %s' % base.missing)
    check(base.doubled == [5601], 'doubled edges %s' % base.doubled)
    check([e for e, _ in base.accepted] == [2101, 5100, 6103, 7104],
          'accepted edges %s' % base.accepted)
    # the flywheel second begins at the expected edge
    check(base(3105) == (2, 8 * (3105 - 3101)), 'time after a missing edge %s' % (base(3105),))
    check(base(5100) == (4, 0), 'time at the edge after two missing ones')
    check(base.count_at(5601) == 4, 'a doubled edge leaves the count')
    # an unlocked checker restarts its count on an early edge and after a timeout
    settings = [(5, 'period', period), (5, 'tolerance', tolerance)]
    base = pps.PpsChecker([100, 600, 1600, 2600], settings, [], 2700)
    check(base.accepted == [(2601, 1)], 'early edge restarts the count %s' % base.accepted)
    base = pps.PpsChecker([100, 1100, 3000, 4000, 5000], settings, [], 5100)
    check(base.accepted == [(5001, 1)], 'timeout restarts the count %s' % base.accepted)
    # a locked checker keeps its phase, so a shifted train reads as missing and doubled
    base = pps.PpsChecker([100, 1100, 2100, 2600, 3600], settings, [], 3700)
    check(base.missing == [3104] and base.doubled == [2601, 3601],
          'phase jump %s %s' % (base.missing, base.doubled))
    # a period write unlocks, so two good edges are needed again
    base = pps.PpsChecker(list(range(100, 9000, period)),
                          [(5, 'period', period), (5, 'tolerance', 2), (4000, 'period', period)],
                          [], 9000)
    check([e for e, _ in base.accepted] == [2101, 3101, 6101, 7101, 8101],
          'unlock on a period write %s' % base.accepted)
    # STATUS shows the lock from the cycle after the locking edge
    check([base.locked_at(cycle) for cycle in (2100, 2101, 2102)] == [False, False, True]
          and [base.locked_at(cycle) for cycle in (6100, 6101, 6102)] == [False, False, True],
          'lock around the locking edges %s' % base.lock_changes)

    # an edge in the access cycle of a period write is ignored, good or doubled,
    # and one in the next cycle is the new reference
    steady = list(range(100, 9000, period))
    settings = [(5, 'period', period), (5, 'tolerance', 2)]
    base = pps.PpsChecker(steady, settings + [(4101, 'period', period)], [], 9000)
    check([e for e, _ in base.accepted] == [2101, 3101, 7101, 8101],
          'good edge in the access cycle %s' % base.accepted)
    check(base.count_at(4101) == 2 and base.locked_at(4101) and not base.locked_at(4102),
          'count and lock around the access cycle')
    base = pps.PpsChecker(sorted(steady + [4600]), settings + [(4601, 'period', period)], [],
                          9000)
    check(not base.doubled and [e for e, _ in base.accepted] == [2101, 3101, 4101, 7101, 8101],
          'doubled edge in the access cycle %s %s' % (base.doubled, base.accepted))
    base = pps.PpsChecker(steady, settings + [(4100, 'period', period)], [], 9000)
    check([e for e, _ in base.accepted] == [2101, 3101, 6101, 7101, 8101],
          'edge in the cycle after the access %s' % base.accepted)
    # a window that ends in the access cycle counts no missing edge, one that
    # ends in the cycle before does, and one that ends after it is unlocked
    gap = [pin for pin in steady if pin != 4100]
    for access, missing in ((4102, []), (4103, []), (4104, [4103])):
        base = pps.PpsChecker(gap, settings + [(access, 'period', period)], [], 9000)
        check(base.missing == missing, 'window end and access %d %s' % (access, base.missing))
        check(base.count_at(access + 1) == 2 + len(missing) and base.locked_at(access)
              and not base.locked_at(access + 1), 'count and lock after access %d' % access)
        check([e for e, _ in base.accepted] == [2101, 3101, 7101, 8101],
              'edges after access %d %s' % (access, base.accepted))
    # An unlocked checker's window end in the access cycle counts nothing, and
    # the next edge starts again. This cannot show where the reference ends,
    # because the write clears it from the cycle after the access anyway.
    base = pps.PpsChecker(gap[:1] + [pin for pin in gap if pin > 4100],
                          settings + [(1103, 'period', period)], [], 9000)
    check(not base.missing and [e for e, _ in base.accepted] == [7101, 8101],
          'unlocked window end in the access cycle %s %s' % (base.missing, base.accepted))


@test
def pps_lowered_tolerance():
    from kfs_model import pps
    period = 1150
    first = 1001
    pins = [first - 1 + k * period for k in range(12) if k != 4]
    settings = [(5, 'period', period), (7, 'tolerance', 285)]
    later = [first + k * period for k in range(5, 12)]
    end = first + 13000

    # the window of the missing edge ends at reference + P + T
    base = pps.PpsChecker(pins, settings, [], end)
    check(base.missing == [first + 4885], 'constant tolerance %s' % base.missing)
    check(base(first + 4886) == (3, 8 * 286), 'time after the missing edge')

    # lowered past the window end, it decides as the new value acts, two cycles
    # after the write access
    lowered = settings + [(first + 4768, 'tolerance', 116)]
    base = pps.PpsChecker(pins, lowered, [], end)
    check(base.missing == [first + 4770], 'lowered tolerance %s' % base.missing)
    check(base.count_at(first + 4770) == 2 and base.count_at(first + 4771) == 3,
          'count rises in the cycle after the decision')
    check(base(first + 4771) == (3, 8 * 171), 'the second began at the expected edge')
    check([e for e, _ in base.accepted][2:] == later and not base.doubled,
          'edges after the missing one %s %s' % (base.accepted, base.doubled))
    check(base.count_at(first + 12650) == 10, 'count after the last edge')

    # an edge in that cycle meets the moved reference and is doubled
    base = pps.PpsChecker(sorted(pins + [first + 4769]), lowered, [], end)
    check(base.missing == [first + 4770] and base.doubled == [first + 4770],
          'edge in the decision cycle %s %s' % (base.missing, base.doubled))
    check([e for e, _ in base.accepted][2:] == later, 'edges after it %s' % base.accepted)

    # lowered in the cycle before the decision, the reference does not move
    base = pps.PpsChecker(pins, settings + [(first + 4884, 'tolerance', 116)], [], end)
    check(base.missing == [first + 4885], 'write before the decision %s' % base.missing)
    check(base(first + 4886) == (3, 8 * 286), 'time base unshifted')
    check([e for e, _ in base.accepted][2:] == later and not base.doubled,
          'edges after the write %s %s' % (base.accepted, base.doubled))


@test
def pattern_check():
    from kfs_model import ingress
    beats = 40
    n = np.arange(beats * 8).reshape(beats, 8) % 256
    x = np.where(n >= 128, n - 256, n)
    y = x.copy()
    valid = np.full(beats, 3, dtype=np.uint8)
    x[10, 3] += 1
    y[20, 0] += 1
    valid[30] = 1
    failing = ingress.pattern_errors(x, y, valid, [(0, beats)])
    # the ramp went on through X's invalid beat 30, so beat 31 is 16 ahead
    check(list(failing) == [10, 20, 21, 31], 'failing beats %s' % list(failing))
    check(len(ingress.pattern_errors(x, y, valid, [(11, 19)])) == 0, 'window without errors')


@test
def control_start_stop_and_late_arm():
    from kfs_model import control, regs, scenario
    from kfs_model.common import Sizes
    p = scenario.Scenario()
    p.coefficients = None
    p.start(100)
    p.at_spectrum(20, 10, 'arm', 10, sk_m=32)
    p.at_spectrum(30, 10, 'arm', 40, sk_m=16)
    p.at_spectrum(50, 5, 'stop')
    p.run(100 + 60 * 128)
    case = p.build()
    plan = control.plan(case, Sizes(10))
    run = plan.runs[0]
    check(run['spectra'] == 51, 'stop ends the run after spectrum 50: %d' % run['spectra'])
    arms = [e for e in plan.events if e[0] == 'arm']
    check(arms[0][3] == 'late' and arms[1][3] == 'taken', 'arm outcomes %s' % arms)
    check([c[0] for c in run['configs']] == [0, 40], 'commit at spectrum 40')
    start = [e for e in plan.events if e[0] == 'start'][0]
    check(start[2] == start[1] + regs.START_LATENCY, 'sample 0 is the pin beat after the access')


@test
def control_drain_after_stop():
    from kfs_model import control, regs, scenario
    from kfs_model.common import Sizes
    # D with d = 15 and B, as tabulated in the interface note (Run control, Stop)
    table = {10: (339, 467), 11: (596, 852), 12: (1112, 1624), 17: (32867, 49251)}
    for log2, (drain, bound) in table.items():
        sizes = Sizes(log2)
        frame = sizes.frame_cycles

        def stopped(spectra, offset, held=None, **fields):
            p = scenario.Scenario()
            p.size(log2)
            p.coefficients = None
            p.disable_rings()
            p.configure(0, **fields)
            p.start(100)
            p.at_spectrum(spectra - 1, offset, 'stop')
            if held is not None:
                p.at_spectrum(spectra - 1, offset + held, 'W', 'CONTROL', 0x1)
            p.run(100 + (spectra + 12) * frame)
            plan = control.plan(p.build(), sizes)
            run = plan.runs[0]
            check(run['spectra'] == spectra, '%d: run of %d spectra' % (log2, run['spectra']))
            return plan, run, run['end_beat'] - 1

        # pin beat a+1 is the first beat of the last spectrum, which ends a record
        plan, run, last = stopped(10, -2, fb_enable=1, fb_time_sum=1)
        check(run['idle'] - last == drain, '%d: D %d' % (log2, run['idle'] - last))
        check(run['idle'] - run['stop_access'] == bound,
              '%d: B %d' % (log2, run['idle'] - run['stop_access']))
        plan, run, last = stopped(10, frame // 2, fb_enable=0)
        check(run['idle'] - last == drain - 9, '%d: filterbank off' % log2)
        # spectra 3 to 9 leave a record of two open
        plan, run, last = stopped(10, 5, fb_enable=1, fb_time_sum=2)
        check(run['idle'] - last == drain - 6, '%d: open record' % log2)
        plan, run, last = stopped(11, 5, fb_enable=1, fb_time_sum=2)
        check(run['idle'] - last == drain, '%d: record of two complete' % log2)
        plan, run, last = stopped(4, 5, fb_enable=1, fb_time_sum=1)
        check(run['idle'] - last == drain, '%d: four spectra drain like more' % log2)
        plan, run, last = stopped(3, 5, fb_enable=1, fb_time_sum=1)
        check(run['idle'] - last == 9, '%d: warm-up spectra only' % log2)

        # a START before the idle cycle is held to the cycle after it, and one in it is not
        plan, run, last = stopped(10, -2, held=bound - 1, fb_enable=1, fb_time_sum=1)
        check(plan.runs[1]['start'] == run['idle'] + 1 and len(plan.held) == 1,
              '%d: held START' % log2)
        plan, run, last = stopped(10, -2, held=bound, fb_enable=1, fb_time_sum=1)
        check(plan.runs[1]['start'] == run['stop_access'] + bound + regs.START_LATENCY
              and not plan.held, '%d: START at the bound starts at once' % log2)


@test
def control_start_on_pps():
    from kfs_model import chain, control, regs, scenario
    from kfs_model.common import Sizes
    p = scenario.Scenario()
    p.coefficients = None
    p.disable_rings()
    p.write(0, 'PPS_PERIOD', 3000)
    p.write(0, 'PPS_TOLERANCE', 4)
    # the fourth edge is missing and a doubled one comes before the fifth
    for k in (0, 1, 2, 3, 5):
        p.pps(1000 + 3000 * k)
    p.pps(15000)
    p.configure(100, diode_enable=1, diode_period=4, diode_on=1)
    p.start_on_pps(11000)
    p.read_pps(16500)
    p.at_spectrum(20, 5, 'stop')
    p.run(22000)
    case = p.build()
    sizes = Sizes(10)
    plan = control.plan(case, sizes)
    offset = plan.offset
    start = plan.runs[0]['start']
    check(start == offset + 16001, 'start on the edge after the flywheel: %d' % (start - offset))
    reads = {e[2]: e[3] for e in plan.timeline if e[1] == 'R'}
    check(reads[regs.REGISTERS['PPS_LATCH_SPECTRUM_HI']] == 1 << 31, 'latch valid at spectrum 0')
    check(reads[regs.REGISTERS['PPS_LATCH_COUNT']] == 4, 'count after one missing edge')
    # 500 cycles into the run spectrum 3 has not reached the filterbank yet
    check(reads[regs.REGISTERS['STATUS']] == 0xA01, 'running, locked and loading')
    check(plan.time_base.missing[0] == offset + 13005, 'missing decision')
    check(plan.time_base.doubled == [offset + 15001], 'doubled edge')
    changes = chain.diode_transitions(plan, sizes, plan.cycles)
    check(changes[:2] == [(start + 2, 1, 0, 0), (start + 130, 0, 0, 1)],
          'diode pin changes %s' % changes[:2])
    check(changes[-1] == (start + 21 * 128 + 2, 0, 0, 21), 'pin falls after the last spectrum')


@test
def control_commit_refusals():
    from kfs_model import control, regs, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    frame = sizes.frame_cycles
    p = scenario.Scenario()
    p.coefficients = None
    # armed while stopped, a second arm is refused and does not replace it, while
    # its commit spectrum write is kept
    p.arm(10, 30, stokes_shift=18)
    p.arm(30, 10, error=True, stokes_shift=19)
    p.read(40, 'STOKES_SHIFT')
    p.read(40, 'COMMIT_SPECTRUM_LO')
    p.start(100)
    # during the run a shadow write and an arm are refused while the commit of
    # spectrum 30 is pending, and both are accepted after it completes
    p.at_spectrum(31, 10, 'W', 'SK_M', 32, error=True)
    p.at_spectrum(31, 10, 'arm', 50, error=True, integ_length=128)
    p.at_spectrum(40, 10, 'R', 'SK_M')
    p.at_spectrum(40, 10, 'arm', 50, integ_length=128)
    p.at_spectrum(45, 10, 'R', 'STATUS')
    p.at_spectrum(60, 5, 'stop')
    p.run(100 + 70 * frame)
    case = p.build()
    plan = control.plan(case, sizes)
    run = plan.runs[0]
    check([(first, cfg['stokes_shift'], cfg['integ_length']) for first, _, cfg in run['configs']]
          == [(0, 18, 1024), (30, 18, 1024), (50, 18, 128)], 'configs %s' % run['configs'])
    refused = [e for e in plan.events if e[0] == 'refused']
    check(len(refused) == 5, 'refused writes %s' % refused)
    reads = [e for e in plan.timeline if e[1] == 'R']
    check([e[3] for e in reads[:3]] == [18, 10, 64], 'reads %s' % reads[:3])
    check(reads[3][3] & 0x1E0 == 0x060, 'armed and pending %s' % (reads[3],))
    errors = [e for e in plan.timeline if e[1] == 'W' and 'E' in e[4:]]
    check(len(errors) == 5, 'PSLVERR lines %s' % errors)
    # a write the case expects to fail while the model accepts it stops the case
    p = scenario.Scenario()
    p.coefficients = None
    p.write(10, 'SK_M', 32, error=True)
    p.run(1000)
    try:
        control.plan(p.build(), sizes)
        check(False, 'disagreement on PSLVERR not reported')
    except ValueError:
        pass


@test
def control_stop_against_commit():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    frame = sizes.frame_cycles
    p = scenario.Scenario()
    p.coefficients = None
    p.start(100)
    p.at_spectrum(10, 10, 'arm', 20, sk_m=32)
    p.at_spectrum(20, -1, 'stop')
    second = 100 + 40 * frame
    p.start(second)
    p.at_spectrum(10, 10, 'arm', 20, sk_m=16, run=1)
    p.at_spectrum(20, 0, 'stop', run=1)
    third = second + 40 * frame
    p.arm(third, 5, sk_m=64)
    p.stop(third + 50)
    p.run(third + 100)
    plan = control.plan(p.build(), sizes)
    first, second_run = plan.runs
    check([c[0] for c in first['configs']] == [0] and first['spectra'] == 21,
          'one cycle before the take the STOP cancels %s' % first['configs'])
    check([c[0] for c in second_run['configs']] == [0, 20] and second_run['spectra'] == 21,
          'in the take cycle the take wins %s' % second_run['configs'])
    commits = plan.commits
    check(commits[0].cancel is not None and commits[1].cancel is None
          and commits[2].cancel is not None, 'cancels %s' % [c.cancel for c in commits])
    lines = control.expected_irq(plan, sizes)
    check(len(lines) == 1 and lines[0].split()[1] == str(second_run['start'] + 1 + 20 * frame),
          'irq lines %s' % lines)


@test
def control_late_arm_and_event_wins():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    p = scenario.Scenario()
    p.coefficients = None
    p.start(100)
    # ARM accesses 7 cycles after the line: one cycle before the decision, then in it
    p.at_spectrum(20, -7, 'arm', 20, sk_m=32)
    p.at_spectrum(40, -6, 'arm', 40, sk_m=16)
    p.at_spectrum(41, 0, 'R', 'STATUS')
    p.at_spectrum(41, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(41, 10, 'W', 'IRQ_STATUS', 0x0C)
    p.at_spectrum(41, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(50, 5, 'stop')
    p.run(100 + 60 * 128)
    plan = control.plan(p.build(), sizes)
    arms = [e[3] for e in plan.events if e[0] == 'arm']
    check(arms == ['taken', 'late'], 'arm outcomes %s' % arms)
    reads = [e for e in plan.timeline if e[1] == 'R']
    check(reads[0][3] & 0x100 and reads[1][3] & 0x0C == 0x0C and reads[2][3] & 0x0C == 0,
          'late arm status and interrupt %s' % reads)


@test
def control_arm_after_stop():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)

    def plan_with(arm_offset):
        p = scenario.Scenario()
        p.coefficients = None
        p.start(100)
        p.at_spectrum(50, 5, 'stop')
        p.at_spectrum(50, arm_offset, 'arm', 20, sk_m=32)
        p.run(100 + 70 * 128)
        return control.plan(p.build(), sizes)

    # the ARM's access comes 7 cycles after its line, behind three writes, and the
    # run ends at the first pin beat of spectrum 51
    late = plan_with(60)
    check([e[3] for e in late.events if e[0] == 'arm'] == ['late after a stop'],
          'ARM inside the last spectrum %s' % late.events)
    check(len(late.late_arms) == 1 and not late.commits, 'late ARM makes no commit')
    for offset in (128 - 7, 128):
        try:
            plan_with(offset)
        except control.Unsure:
            continue
        raise AssertionError('ARM %d cycles into spectrum 50 is not refused' % offset)
    taken = plan_with(128 + 1)
    check([e[3] for e in taken.events if e[0] == 'arm'] == ['while stopped'],
          'ARM once INGRESS_RUNNING is 0 %s' % taken.events)


@test
def control_refused_control_writes():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    p = scenario.Scenario()
    p.coefficients = None
    p.start(100)
    p.at_spectrum(10, 0, 'W', 'CONTROL', 0x101)
    p.at_spectrum(11, 0, 'W', 'CONTROL', 0x10C)
    p.at_spectrum(12, 0, 'W', 'CONTROL', 0x100)
    p.at_spectrum(20, 5, 'stop')
    p.run(100 + 30 * 128)
    try:
        control.plan(p.build(), Sizes(10))
    except ValueError as error:
        check('STATS_CLEAR' in str(error), 'an accepted clear during a run: %s' % error)
    else:
        raise AssertionError('accepted STATS_CLEAR after a run is not flagged')
    p.timeline.pop(3)
    plan = control.plan(p.build(), Sizes(10))
    refused = [e for e in plan.timeline if e[1] == 'W' and e[2] == 0x0008 and 'E' in e[4:]]
    check(len(refused) == 2 and not plan.stats_clears, 'refused CONTROL writes %s' % refused)


def _loading_end(start, sizes):
    """Last cycle of START_LOADING for a run that reaches spectrum 3."""
    from kfs_model import chain, control
    return start + control.PFB_WARM_UP * sizes.frame_cycles + chain.sk_latency(sizes) \
        + control.SK_FILTERBANK_LATENCY + control.FILTERBANK_LOAD_DELAY


def _status_reads(plan):
    """STATUS reads by access cycle."""
    from kfs_model import control, regs
    return {a: e[3] for a, e in control.schedule(plan.timeline)
            if e[1] == 'R' and e[2] == regs.REGISTERS['STATUS']}


def _arm_lines(plan):
    """ARM writes by access cycle, True where PSLVERR is expected."""
    from kfs_model import control, regs
    return {a: 'E' in e[4:] for a, e in control.schedule(plan.timeline)
            if e[1] == 'W' and e[2] == regs.REGISTERS['CONTROL'] and e[3] == 0x8}


@test
def control_start_loading_until_filterbank():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    frame = sizes.frame_cycles
    base = scenario.Scenario()
    base.coefficients = None
    base.start(100)
    first = control.plan(dict(base.build(), cycles=100 + 10 * frame), sizes)
    start = first.runs[0]['start']
    last = _loading_end(start, sizes)

    # a line in cycle c has its access in c+1
    def plan_with(final):
        p = scenario.Scenario()
        p.coefficients = None
        p.start(100)
        p.at_spectrum(0, 40, 'configure', stokes_shift=19)
        p.at_spectrum(0, 50, 'W', 'COMMIT_SPECTRUM_LO', 40)
        p.at_spectrum(0, 60, 'W', 'CONTROL', 0x8, error=True)
        p.at_spectrum(0, 0, 'R', 'STATUS')
        p.at_spectrum(0, last - start - 21, 'R', 'STATUS')
        p.at_spectrum(0, last - start - 11, 'W', 'CONTROL', 0x8)
        p.at_spectrum(0, last - start + final - 1, 'W', 'CONTROL', 0x8)
        p.at_spectrum(0, last - start + 19, 'R', 'STATUS')
        p.at_spectrum(60, 5, 'stop')
        p.run(100 + 70 * frame)
        return control.plan(p.build(), sizes)

    plan = plan_with(0)
    check(plan.runs[0]['start'] == start, 'same start')
    reads = _status_reads(plan)
    check(reads[start + 1] & 0x800, 'START_LOADING set from the cycle after the pulse')
    check(reads[last - 20] & 0x800 and not reads[last + 20] & 0x800,
          'START_LOADING around its end %s' % reads)
    check(list(_arm_lines(plan).items()) == [(start + 61, True), (last - 10, True), (last, True)],
          'ARM refused up to cycle %d %s' % (last, _arm_lines(plan)))
    check(len(plan.runs[0]['configs']) == 1 and not plan.commits, 'no commit')
    plan = plan_with(1)
    check(not _arm_lines(plan)[last + 1], 'ARM taken after cycle %d' % last)
    run = plan.runs[0]
    check([(first, cfg['stokes_shift']) for first, _, cfg in run['configs']] == [(0, 17), (40, 19)],
          'one commit at spectrum 40 %s' % run['configs'])
    check(len([e for e in plan.events if e[0] == 'arm refused']) == 2, 'two refusals')
    check(not plan.late_arms, 'a refused ARM is never late')


@test
def control_start_loading_short_run():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    frame = sizes.frame_cycles

    def plan_with(arm_offset, spectra=2):
        p = scenario.Scenario()
        p.coefficients = None
        p.start(100)
        p.at_spectrum(spectra - 1, 5, 'stop')
        p.at_spectrum(spectra - 1, arm_offset, 'W', 'CONTROL', 0x8)
        p.at_spectrum(spectra - 1, arm_offset - 20, 'R', 'STATUS')
        p.run(100 + 10 * frame)
        return control.plan(p.build(), sizes)

    # a run of warm-up spectra only clears START_LOADING in its first idle cycle
    plan = plan_with(frame + 30)
    run = plan.runs[0]
    idle = run['idle']
    check(idle == run['end_beat'] - 1 + control.WARM_UP_DRAIN, 'idle cycle')
    offset = idle - (run['start'] + frame)
    check(_arm_lines(plan_with(offset - 1))[idle], 'ARM in the idle cycle refused')
    accepted = plan_with(offset)
    check(not _arm_lines(accepted)[idle + 1] and len(accepted.commits) == 1,
          'ARM after the idle cycle accepted')
    reads = _status_reads(plan_with(offset + 19))
    check(reads[idle] & 0x800, 'set in the idle cycle %s' % reads)
    reads = _status_reads(plan_with(offset + 20))
    check(not reads[idle + 1] & 0x800, 'clear after it %s' % reads)

    # a STOP after spectrum 3 leaves the end at spectrum 3 reaching the filterbank
    plan = plan_with(2 * frame, spectra=5)
    last = _loading_end(plan.runs[0]['start'], sizes)
    check(last < plan.runs[0]['idle'], 'spectrum 3 ends it before the drain')
    offset = last - (plan.runs[0]['start'] + 4 * frame)
    check(_arm_lines(plan_with(offset - 1, spectra=5))[last], 'ARM in the last cycle')
    check(not _arm_lines(plan_with(offset, spectra=5))[last + 1], 'ARM after it')


@test
def control_start_loading_pulse_cycle():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    frame = sizes.frame_cycles

    def plan_with(offset):
        p = scenario.Scenario()
        p.coefficients = None
        p.disable_rings()
        p.write(0, 'PPS_PERIOD', 3000)
        p.write(0, 'PPS_TOLERANCE', 4)
        for k in range(8):
            p.pps(1000 + 3000 * k)
        p.write(200, 'COMMIT_SPECTRUM_LO', 10)
        p.start_on_pps(5000)
        p.at_spectrum(0, offset, 'W', 'CONTROL', 0x8)
        # held START: its pulse comes in the cycle after the first idle cycle
        p.at_spectrum(20, 5, 'stop')
        p.at_spectrum(20, 10, 'W', 'CONTROL', 0x1)
        p.at_spectrum(0, offset, 'W', 'CONTROL', 0x8, run=1)
        p.at_spectrum(30, 5, 'stop', run=1)
        p.run(24000)
        return control.plan(p.build(), sizes)

    pulse = plan_with(-1)
    starts = [run['start'] for run in pulse.runs]
    check(len(pulse.held) == 1 and starts[0] == pulse.offset + 7001, 'starts %s' % starts)
    arms = _arm_lines(pulse)
    check(arms == {starts[0]: True, starts[1]: True}, 'ARM in the pulse cycle refused %s' % arms)
    check(not pulse.commits, 'no commit')
    before = plan_with(-2)
    arms = _arm_lines(before)
    check(arms == {starts[0] - 1: False, starts[1] - 1: False} and len(before.commits) == 2,
          'ARM in the cycle before the pulse taken with the start %s' % arms)
    check([c[0] for c in before.runs[0]['configs']] == [0, 10]
          and [c[0] for c in before.runs[1]['configs']] == [0, 10], 'commits taken by the runs')


@test
def control_start_loading_warm_up_commit_and_reset():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    frame = sizes.frame_cycles
    # a commit at spectrum 2 gives spectrum 3 a count other than the start's, and
    # the flag still clears when spectrum 3 reaches the filterbank
    reads = {}
    for spectrum in (None, 2):
        p = scenario.Scenario()
        p.coefficients = None
        if spectrum is not None:
            p.arm(20, spectrum, stokes_shift=18)
        p.start(100)
        p.at_spectrum(2, 10, 'R', 'STATUS')
        p.at_spectrum(20, 10, 'R', 'STATUS')
        p.at_spectrum(30, 5, 'stop')
        p.run(100 + 40 * frame)
        reads[spectrum] = list(_status_reads(control.plan(p.build(), sizes)).values())
    check([value & 0x800 for value in reads[2]] == [0x800, 0]
          and [value & 0x800 for value in reads[None]] == [0x800, 0],
          'START_LOADING with and without a warm-up commit %s' % reads)

    # reset clears the flag
    p = scenario.Scenario()
    p.coefficients = None
    p.start(100)
    p.reset(100 + 2 * frame)
    p.read(100 + 2 * frame + 60, 'STATUS')
    p.run(100 + 4 * frame)
    reads = _status_reads(control.plan(p.build(), sizes))
    check(list(reads.values()) == [0], 'cleared by reset %s' % reads)


@test
def control_poll_until_loaded():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    frame = sizes.frame_cycles
    p = scenario.Scenario()
    p.coefficients = None
    p.start(100)
    p.poll('loaded', 0, 20, 'START_LOADING', every=16)
    p.after_poll('loaded', 4, 'arm', 40, stokes_shift=19)
    p.after_poll('loaded', 20, 'R', 'STATUS')
    p.at_spectrum(60, 5, 'stop')
    p.run(100 + 70 * frame)
    plan = control.plan(p.build(), sizes)
    start = plan.runs[0]['start']
    last = _loading_end(start, sizes)
    reads = sorted(_status_reads(plan).items())
    polled = reads[:-1]
    check(all(value & 0x800 for _, value in polled[:-1]) and not polled[-1][1] & 0x800,
          'poll ends with its first clear read %s' % polled)
    check(polled[-2][0] <= last < polled[-1][0] and polled[-1][0] - polled[-2][0] == 16,
          'poll reads every 16 cycles around cycle %d %s' % (last, polled[-2:]))
    arms = _arm_lines(plan)
    check(list(arms.values()) == [False] and min(arms) > polled[-1][0], 'ARM after the poll')
    check(reads[-1][1] & 0x820 == 0x20, 'commit pending after the poll %s' % (reads[-1],))
    check([c[0] for c in plan.runs[0]['configs']] == [0, 40], 'commit at 40')


# TABLE WINDOWS
def _window_reads(plan, name):
    from kfs_model import regs
    return [(e[3], e[4], 'E' in e[5:]) for e in plan.timeline
            if e[1] == 'R' and e[2] == regs.REGISTERS[name]]


def _load_rows(p, cycle, rows, value):
    points = p.points
    for row in rows:
        for base in (8 * row, points + 8 * row):
            p.write(cycle, 'PFB_COEF_INDEX', base)
            for n in range(base, base + 8):
                p.write(cycle, 'PFB_COEF_DATA', value(n) & 0x3FFFF)


@test
def control_table_index_after_reads():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    points = 1024
    p = scenario.Scenario()
    p.coefficients = None
    p.disable_rings()

    # PFB: two reads move the index onto the slot that closes row 0
    _load_rows(p, 0, [1, 0], lambda n: 100 + n)
    p.write(0, 'PFB_COEF_INDEX', points + 5)
    p.read(0, 'PFB_COEF_DATA')
    p.read(0, 'PFB_COEF_DATA')
    p.write(0, 'PFB_COEF_DATA', 0x3FFFF)
    p.read(0, 'PFB_COEF_INDEX')
    p.write(0, 'PFB_COEF_INDEX', points + 5)
    for _ in range(3):
        p.read(0, 'PFB_COEF_DATA')

    # refused reads leave the index
    p.write(0, 'PFB_COEF_INDEX', 2 * points)
    p.read(0, 'PFB_COEF_DATA')
    p.read(0, 'PFB_COEF_INDEX')

    # gain table
    p.write(0, 'FB_GAIN_INDEX', 10)
    for entry in range(10, 14):
        p.write(0, 'FB_GAIN_DATA', (10 + entry) | (((-entry) & 0xFF) << 16) | 0xFF008000)
    p.write(0, 'FB_GAIN_INDEX', 10)
    p.read(0, 'FB_GAIN_DATA')
    p.read(0, 'FB_GAIN_DATA')
    p.write(0, 'FB_GAIN_DATA', 0x00050007)
    p.read(0, 'FB_GAIN_INDEX')

    # histogram: two reads to the end of the table, then refusals
    p.write(0, 'HISTOGRAM_INDEX', 510)
    p.read(0, 'HISTOGRAM_DATA', 0, 0)
    p.read(0, 'HISTOGRAM_DATA', 0, 0)
    p.read(0, 'HISTOGRAM_INDEX')
    p.read(0, 'HISTOGRAM_DATA', 0, 0)
    p.write(0, 'HISTOGRAM_INDEX', 3)
    p.write(0, 'HISTOGRAM_DATA', 1)
    p.read(0, 'HISTOGRAM_INDEX')

    p.start(3000)
    p.at_spectrum(8, 0, 'stop')
    p.run(3000 + 12 * 128)
    plan = control.plan(p.build(), Sizes(10))

    data = _window_reads(plan, 'PFB_COEF_DATA')
    check(data[:2] == [(1129, 0xFFFFFFFF, False), (1130, 0xFFFFFFFF, False)],
          'PFB reads before the write %s' % data[:2])
    check(data[2:5] == [(1129, 0xFFFFFFFF, False), (1130, 0xFFFFFFFF, False),
                        (0xFFFFFFFF, 0xFFFFFFFF, False)], 'PFB read-back %s' % data[2:5])
    check(data[5] == (0, 0, True), 'read at 2N refused %s' % (data[5],))
    index = [value for value, _, _ in _window_reads(plan, 'PFB_COEF_INDEX')]
    check(index == [points + 8, 2 * points], 'PFB index reads %s' % index)
    coefficients = plan.runs[0]['coefficients']
    check(coefficients[points + 7] == -1 and coefficients[points + 5] == 1129,
          'write lands after the reads')

    gains = _window_reads(plan, 'FB_GAIN_DATA')
    check([value for value, _, _ in gains] == [20 | (246 << 16), 21 | (245 << 16)],
          'gain reads %s' % gains)
    check(_window_reads(plan, 'FB_GAIN_INDEX')[0][0] == 13, 'gain index after the write')
    table = plan.runs[0]['fb_table']
    check(table[12] == 0x00050007 and table[13] == 23 | (243 << 16), 'gain write at 12')

    bins = _window_reads(plan, 'HISTOGRAM_DATA')
    check([error for _, _, error in bins] == [False, False, True], 'histogram read at 512')
    check([value for value, _, _ in _window_reads(plan, 'HISTOGRAM_INDEX')] == [512, 3],
          'histogram index')
    writes = [e for e in plan.timeline if e[1] == 'W' and e[2] == 0x0614]
    check(len(writes) == 1 and 'E' in writes[0][4:], 'histogram write refused')


@test
def control_pfb_staging_register():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    points = 1024
    frame = 128
    old = lambda n: 3 * n + 1  # noqa: E731
    new = lambda n: -2 * n - 5  # noqa: E731
    p = scenario.Scenario()
    p.coefficients = None
    p.disable_rings()
    _load_rows(p, 0, [3, 4], old)

    # row 4 rewritten but for its closing slot, and read back
    p.write(0, 'PFB_COEF_INDEX', 32)
    for n in range(32, 40):
        p.write(0, 'PFB_COEF_DATA', new(n) & 0x3FFFF)
    p.write(0, 'PFB_COEF_INDEX', points + 32)
    for n in range(points + 32, points + 39):
        p.write(0, 'PFB_COEF_DATA', new(n) & 0x3FFFF)
    p.write(0, 'PFB_COEF_INDEX', 32)
    p.read(0, 'PFB_COEF_DATA')
    p.start(3000)
    p.at_spectrum(8, 0, 'stop')

    # the closing slot writes the row, then row 3 closes on what is staged
    cycle = 3000 + 14 * frame
    p.write(cycle, 'PFB_COEF_INDEX', points + 39)
    p.write(cycle, 'PFB_COEF_DATA', new(points + 39) & 0x3FFFF)
    p.write(cycle, 'PFB_COEF_INDEX', 32)
    p.read(cycle, 'PFB_COEF_DATA')
    p.start(cycle + 400)
    p.at_spectrum(8, 0, 'stop', run=1)
    cycle += 400 + 14 * frame
    p.write(cycle, 'PFB_COEF_INDEX', points + 31)
    p.write(cycle, 'PFB_COEF_DATA', 5)
    p.write(cycle, 'PFB_COEF_INDEX', 24)
    p.read(cycle, 'PFB_COEF_DATA')
    p.write(cycle, 'PFB_COEF_INDEX', points + 30)
    p.read(cycle, 'PFB_COEF_DATA')
    p.read(cycle, 'PFB_COEF_DATA')
    p.start(cycle + 400)
    p.at_spectrum(8, 0, 'stop', run=2)
    p.run(cycle + 400 + 12 * frame)
    plan = control.plan(p.build(), Sizes(10))

    rows = [list(range(32, 40)) + list(range(points + 32, points + 40)),
            list(range(24, 32)) + list(range(points + 24, points + 32))]
    first, second, third = [run['coefficients'] for run in plan.runs]
    check(all(first[n] == old(n) for n in rows[0]), 'run 0 keeps the old row 4')
    check(all(second[n] == new(n) for n in rows[0]), 'run 1 has the new row 4')
    check(all(second[n] == old(n) for n in rows[1]), 'run 1 keeps row 3')
    staged = [new(n + 8) for n in rows[1][:-1]] + [5]
    check([int(third[n]) for n in rows[1]] == staged, 'row 3 closes on the staged row 4 values')
    reads = [value for value, _, _ in _window_reads(plan, 'PFB_COEF_DATA')]
    check(reads == [old(32), new(32) & 0xFFFFFFFF, new(32) & 0xFFFFFFFF,
                    new(points + 38) & 0xFFFFFFFF, 5], 'read-back %s' % reads)


@test
def control_pfb_staging_undefined_after_reset():
    from kfs_model import control, scenario
    from kfs_model.common import Sizes
    points = 1024
    p = scenario.Scenario()
    p.coefficients = None
    p.disable_rings()
    _load_rows(p, 0, [2], lambda n: n)
    p.reset(2000)
    p.write(2500, 'PFB_COEF_INDEX', points + 23)
    p.write(2500, 'PFB_COEF_DATA', 9)
    p.start(3000)
    p.at_spectrum(8, 0, 'stop')
    p.run(3000 + 12 * 128)
    try:
        control.plan(p.build(), Sizes(10))
    except ValueError as error:
        check('staging' in str(error), 'undefined staging slots: %s' % error)
    else:
        raise AssertionError('a row closed after reset on undefined slots is not flagged')


@test
def dma_halt_drops_every_later_record():
    from kfs_model import dma
    halt = {'request': 50000, 'latest': dma.fault_latest(50000, 200), 'kind': 'stray'}
    host = {'ring0_size': 1 << 20, 'tail_policy': 'follow', 'halt': halt}
    payload = bytes(1024)
    stream = [{'kind': 'record', 'first_spectrum': n, 'start_cycle': start, 'end_cycle': end,
               'header': {'first_spectrum': n}, 'payload': payload}
              for n, (start, end) in enumerate([(10000, 20000), (30000, 45000),
                                                (46000, 60000), (48000, 49800),
                                                (50300, 51000), (70000, 80000)])]
    dropped = [0, 0]
    out = dma.assign(stream, 0, host, 200000, 200, None, dropped=dropped)
    flags = {record['first_spectrum']: record['flag'] for record in out}
    check(flags.get(0) == 'must' and flags.get(1) == 'must', 'records long before: %s' % flags)
    check(flags.get(3) == 'may', 'record ending just before the fault: %s' % flags)
    check(not {2, 4, 5} & set(flags) and dropped[0] == 3,
          'records ending after the fault are dropped: %s %s' % (flags, dropped))


@test
def control_fault_windows_and_status():
    from kfs_model import control, dma, scenario
    from kfs_model.common import Sizes
    sizes = Sizes(10)
    p = scenario.Scenario()
    p.coefficients = None
    p.axi_slave(max_latency=100)
    p.start(100)
    p.axi_fault(20, 0, 'exokay')
    p.axi_stray(40, 0)
    p.at_spectrum(19, 0, 'R', 'STATUS')
    p.at_spectrum(35, 0, 'R', 'STATUS')
    p.at_spectrum(35, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(36, 0, 'W', 'IRQ_STATUS', 0x80)
    p.at_spectrum(60, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(70, 5, 'stop')
    p.run(100 + 80 * 128)
    plan = control.plan(p.build(), sizes)
    check([f['halts'] for f in plan.faults] == [True, False], 'only the first fault halts')
    first = plan.faults[0]
    check(first['latest'] == dma.fault_latest(first['request'], 100), 'fault window')
    reads = [e for e in plan.timeline if e[1] == 'R']
    status = [(e[3] & e[4]) >> 10 for e in reads if e[2] == 0x000C]
    irq = [(e[3] >> 7) & 1 for e in reads if e[2] == 0x0020 and e[4] & 0x80]
    check(status == [0, 1], 'AXI_HALTED before and after the fault %s' % status)
    check(irq == [1, 0], 'AXI_ERROR once, none for the second fault %s' % irq)
    p.at_spectrum(21, 0, 'R', 'STATUS')
    try:
        control.plan(p.build(), sizes)
    except control.Unsure:
        return
    raise AssertionError('a STATUS read inside the fault window is not refused')


@test
def case_files_round_trip():
    import subprocess
    import tempfile
    out = tempfile.mkdtemp(prefix='kfs_case_')
    subprocess.check_call([sys.executable, os.path.join(HERE, '..', 'gen_case.py'),
                           'white_noise', out], stdout=subprocess.DEVNULL)
    config_lines = dict(line.strip().split('=', 1) for line in open(os.path.join(out, 'tb.cfg')))
    cycles = int(config_lines['cycles'])
    with open(os.path.join(out, 'adc.hex')) as f:
        lines = f.readlines()
    check(len(lines) == cycles, 'one ADC line per cycle')
    check(all(len(line.split()) == 3 for line in lines[:100]), 'ADC line format')
    for ring in (0, 1):
        text = open(os.path.join(out, 'expected_ring%d.txt' % ring)).read().split('\n')
        index = 0
        records_seen = 0
        while index < len(text) and text[index]:
            _, first, length, flag = text[index].split()
            beats = int(length) // 16
            data = b''.join(int(line, 16).to_bytes(16, 'little')
                            for line in text[index + 1:index + 1 + beats])
            fields = records.unpack_header(data)
            check(fields['magic'] == 0x4B46 and fields['record_type'] == ring, 'header word 0')
            check(fields['length'] == int(length), 'length field')
            check(fields['first_spectrum_lo'] == int(first, 16), 'first spectrum')
            check(flag in ('must', 'may'), 'flag')
            index += 1 + beats
            records_seen += 1
        check(records_seen > 0, 'ring %d has records' % ring)


# FLOAT64 TARGET AT REDUCED SIZE
@test
def white_noise_error_reduced_size():
    size = 10
    points = 1 << size
    rng = np.random.default_rng(8)
    x = np.clip(np.round(rng.standard_normal(points * 12) * 20), -128, 127)
    y = np.clip(np.round(rng.standard_normal(points * 12) * 20), -128, 127)
    cfg = config.make(stokes_shift=17)
    powers, _, _ = direct.front(size, x, y, cfg, gen_coefficients.stored_half(size))
    vx, vy = floatref.channels(floatref.frames_of(x, points), floatref.frames_of(y, points),
                               floatref.prototype(size))
    reference = floatref.stokes(vx, vy) * floatref.power_scale(size, cfg['fft_shift'], 17)
    for s in range(powers.shape[0]):
        error = floatref.normalized_error_db(powers[s, :, 0], reference[s, :, 0])
        check(error < -60, 'spectrum %d error %.1f dB' % (s, error))


def main():
    failures = 0
    for function in TESTS:
        try:
            function()
            print('PASS %s' % function.__name__)
        except Exception:
            failures += 1
            print('FAIL %s' % function.__name__)
            traceback.print_exc()
    print('%d of %d model tests passed' % (len(TESTS) - failures, len(TESTS)))
    print('FAIL' if failures else 'PASS')
    sys.exit(1 if failures else 0)


if __name__ == '__main__':
    main()
