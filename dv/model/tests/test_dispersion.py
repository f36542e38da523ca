#!/usr/bin/env python3
import os
import sys
import traceback

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..'))

from kfs_model import adc, chain, control, dispersion, scenario  # noqa: E402
from kfs_model.common import Sizes  # noqa: E402

TESTS = []


def test(function):
    TESTS.append(function)
    return function


def check(condition, message):
    if not condition:
        raise AssertionError(message)


def report(found, trial, width, time):
    print('  found trial %d width %d time %d, S/N %.1f (planted trial %d width %d time %d)'
          % (found['trial'], found['width'], found['time'], found['snr'], trial, width, time))


def check_found(found, trial, width, time):
    report(found, trial, width, time)
    check((found['trial'], found['width'], found['time']) == (trial, width, time),
          'event at trial %d width %d time %d' % (found['trial'], found['width'], found['time']))


# DELAY CURVE
@test
def curve_extremes_and_order():
    for inverted in (False, True):
        for channel_log2 in (4, 5):
            u = dispersion.delay_curve(17, channel_log2, 1400.0, inverted=inverted)
            f = dispersion.channel_frequencies(17, channel_log2, 1400.0, inverted)
            outputs = (1 << 16) >> channel_log2
            check(len(u) == outputs, 'one entry per output channel')
            check(u.min() >= 0 and u.max() == 65535, 'range %d to %d' % (u.min(), u.max()))
            steps = np.diff(u)
            if inverted:
                check(np.all(steps >= 0), 'inverted band rises with o')
                check(u[0] == 0 and u[-1] == 65535, 'inverted extremes')
            else:
                check(np.all(steps <= 0), 'upright band falls with o')
                check(u[0] == 65535 and u[-1] == 0, 'upright extremes')
            check(abs(f.max() - f.min() - 1536 * (1 - 1 / outputs)) < 1e-6, 'band span')
            # cold-plasma delay in seconds per unit DM behind the highest channel
            lag = 4.148808e3 * (f ** -2 - f.max() ** -2)
            check(np.abs(u - 65535 * lag / lag.max()).max() <= 0.5, 'shape of f^-2')


@test
def curve_reference_at_band_edge():
    f = dispersion.channel_frequencies(12, 4, 1500.0, inverted=True)
    edge = 1500.0 + 768.0
    u = dispersion.delay_curve(12, 4, 1500.0, reference=edge, inverted=True)
    expect = int(np.floor(65535 * (f[0] ** -2 - edge ** -2) / (f[-1] ** -2 - edge ** -2) + 0.5))
    check(u[0] == expect and u[0] > 0, 'top channel u %d, expected %d' % (u[0], expect))
    check(u[-1] == 65535, 'largest entry')
    try:
        dispersion.delay_curve(12, 4, 1500.0, reference=f.max() - 1.0)
    except ValueError:
        pass
    else:
        raise AssertionError('a reference inside the band gives negative entries')


# TRIAL GRID
@test
def grid_reaches_wanted_delay():
    u = dispersion.delay_curve(17, 4, 1400.0)
    first, step = dispersion.trial_grid(u, 64, 800)
    k = dispersion.trial_scales(first, step, 64)
    table = dispersion.delays(u, k)
    largest = table.max(axis=1)
    print('  reference grid: k_0 %d, dk %d, largest delay %d' % (first, step, largest[-1]))
    check(first == 0 and k[-1] <= 65535, 'scales')
    # dk is whole, so the last delay can miss by half a step of 63 trials
    check(abs(largest[-1] - 800) <= 63 * u.max() / 65536 / 2 + 1,
          'last trial delays %d' % largest[-1])
    check(largest[0] == 0 and np.all(np.diff(largest) > 0), 'delays grow with d')
    check(np.all(np.diff(table, axis=1) <= 0), 'every trial keeps the order of the curve')


@test
def delay_rounds_half_up():
    u = np.array([0, 1, 32768, 21845, 65535, 49152])
    table = dispersion.delays(u, [1, 3, 65535])
    check(list(table[0]) == [0, 0, 1, 0, 1, 1], 'k = 1 %s' % list(table[0]))
    check(list(table[1]) == [0, 0, 2, 1, 3, 2], 'k = 3 %s' % list(table[1]))
    check(list(table[2]) == [0, 1, 32768, 21845, 65534, 49151], 'k = 65535 %s' % list(table[2]))


# DEDISPERSION AND BOXCAR
@test
def dedispersion_against_loops():
    rng = np.random.default_rng(21)
    samples, channels = 40, 12
    y = rng.integers(0, 256, (samples, channels))
    table = np.array([[0] * channels, [2] * channels,
                      [9, 8, 8, 6, 5, 5, 5, 3, 3, 2, 2, 2]])
    for span in dispersion.SPANS:
        trials = dispersion.dedisperse(y, table, span)
        for d, series in enumerate(trials):
            lo = -min(table[d]) if span == 'complete' else 0
            expect = []
            for t in range(lo, samples):
                if t + max(table[d]) >= samples:
                    break
                total = 0
                for o in range(channels):
                    total += int(y[t + table[d][o], o])
                expect.append(total)
            check(series.first == lo, 'first time of trial %d (%s)' % (d, span))
            check(list(series.values) == expect, 'sums of trial %d (%s)' % (d, span))
    check(dispersion.dedisperse(y, table)[1].first == -2, 'opened output times')


@test
def boxcar_sums():
    series = dispersion.Series(5, np.array([1, 2, 3, 4, 5]))
    sums = dispersion.boxcar(series, 3)
    check(list(sums[0]) == [1, 2, 3, 4, 5], 'width 1')
    check(list(sums[1]) == [1, 3, 5, 7, 9], 'width 2')
    check(list(sums[2]) == [1, 3, 6, 10, 14], 'width 4, zero before the first time')


def _synthetic(u, scales, trial, width, time, samples, amplitude, seed):
    rng = np.random.default_rng(seed)
    channels = len(u)
    y = np.clip(np.round(64 + 8 * rng.standard_normal((samples, channels))), 0, 255)
    lag = dispersion.delays(u, scales)[trial]
    for o in range(channels):
        y[time + lag[o]:time + lag[o] + width, o] += amplitude
    return y.astype(np.int64)


def _grid(u, width):
    # a step of 4 widths at the largest u keeps a neighbouring trial near half the S/N
    first, step = dispersion.trial_grid(u, 16, 60 * width)
    return dispersion.trial_scales(first, step, 16)


@test
def planted_pulse_in_filterbank_values():
    # amplitudes give an S/N near 15 to 20, and about 45 at width 32 to fix its time
    cases = [(False, None, 5, 1, 30, 11), (True, None, 11, 8, 17, 5),
             (False, 'edge', 2, 32, 40, 6), (True, 'edge', 14, 4, 3, 7)]
    for inverted, reference, trial, width, time, amplitude in cases:
        edge = 1500.0 + 768.0 if reference else None
        u = dispersion.delay_curve(12, 4, 1500.0, reference=edge, inverted=inverted)
        scales = _grid(u, width)
        samples = 60 * width + time + width + 80
        y = _synthetic(u, scales, trial, width, time, samples, amplitude, 30 + trial)
        trials = dispersion.dedisperse(y, dispersion.delays(u, scales))
        check_found(dispersion.find_event(trials, 8), trial, width, time)


# DISPERSED PULSE FROM THE ADC MODEL
@test
def adc_pulse_blocks_and_seed():
    p = scenario.Scenario()
    p.size(10)
    p.dispersed_pulse(start_cycle=3 * p.frame_cycles, delays=np.arange(32) // 4, time=2,
                      width=2, rms=10, time_sum=2)
    description = p.build()['adc']
    cycles = 40 * p.frame_cycles
    first = adc.build_stream(description, cycles, 5)
    again = adc.build_stream(description, cycles, 5)
    other = adc.build_stream(description, cycles, 6)
    check(np.array_equal(first[0], again[0]) and np.array_equal(first[1], again[1]),
          'same seed, same samples')
    check(not np.array_equal(first[0], other[0]), 'another seed, other samples')
    check(not np.array_equal(first[0], first[1]), 'polarizations drawn apart')
    # blocks of N samples from 1.5 frames before spectrum 3, two spectra per time sample
    points, outputs = 1024, 32
    origin = 3 * points - 3 * points // 2
    arrival = 2 + np.arange(outputs) // 4
    for lanes in first[:2]:
        samples = lanes.reshape(-1).astype(float)
        begin, end = origin + 4 * points, origin + 22 * points
        check(not samples[:begin].any() and not samples[end:].any(), 'quiet outside the pulse')
        for block in range(4, 22):
            wave = samples[origin + block * points:][:points]
            power = np.abs(np.fft.rfft(wave)[:points // 2]) ** 2
            on = np.repeat((block // 2 >= arrival) & (block // 2 < arrival + 2), 16)
            level = power[on].mean() / (points * 100)
            check(0.7 < level < 1.3, 'block %d power %.2f of rms 10 noise' % (block, level))
            check(power[~on].mean() < 0.01 * power[on].mean(), 'block %d outside its channels'
                  % block)


def _chain_case(delays, trial_time, width, rms, time_sum, records, seed):
    p = scenario.Scenario()
    p.size(12)
    p.seed(seed)
    p.noise(rms=20)
    channels = len(delays)
    # mean filterbank value about 64
    p.fb_table(gain=954 // time_sum, offset=0, entries=channels)
    p.configure(0, fb_enable=1, fb_channel_log2=4, fb_time_sum=time_sum, fb_bits=0,
                fb_shift=16)
    p.start(100)
    stop = 3 + time_sum * records
    p.at_spectrum(stop, 40, 'stop')
    p.run(100 + (stop + 30) * p.frame_cycles)
    sizes = Sizes(12)
    plan = control.plan(p.build(), sizes)
    # time sample 0 starts at spectrum 3, the first one past the PFB warm-up
    start = plan.runs[0]['start'] - plan.offset + 3 * p.frame_cycles
    p.dispersed_pulse(start_cycle=start, delays=delays, time=trial_time, width=width, rms=rms,
                      time_sum=time_sum)
    case = p.build()
    plan = control.plan(case, sizes)
    description = chain.resolve_adc(case['adc'], plan, sizes)
    pins = adc.build_stream(description, plan.cycles, case['seed'])
    streams, _ = chain.simulate(sizes, plan, pins)
    items = [item for item in streams[1] if item['kind'] == 'record']
    numbers = [item['first_spectrum'] for item in items]
    check(len(items) >= records and numbers == list(range(3, 3 + time_sum * len(items), time_sum)),
          'consecutive filterbank records from spectrum 3')
    return np.stack([np.frombuffer(item['payload'], dtype=np.uint8)[:channels]
                     for item in items]).astype(np.int64)


def _chain_search(inverted, reference, time_sum, trial, width, time, rms, seed):
    u = dispersion.delay_curve(12, 4, 1500.0, reference=reference, inverted=inverted)
    table = dispersion.delays(u, _grid(u, width))
    records = table.max() + time + width + 60
    y = _chain_case(table[trial], time, width, rms, time_sum, records, seed)
    quiet = np.ones(y.shape, dtype=bool)
    for o in range(y.shape[1]):
        quiet[time + table[trial][o] - 1:time + table[trial][o] + width + 1, o] = False
    print('  S = %d, filterbank values: mean %.1f, rms %.1f, range %d to %d'
          % (time_sum, y[quiet].mean(), y[quiet].std(), y.min(), y.max()))
    check(y.max() < 255 and y.min() > 0, 'values clear of the clip')
    trials = dispersion.dedisperse(y, table)
    check_found(dispersion.find_event(trials, 8), trial, width, time)


@test
def adc_pulse_found_after_filterbank():
    _chain_search(False, None, 2, 9, 4, 12, 7, 41)


@test
def adc_pulse_found_inverted_band_single_spectrum():
    _chain_search(True, 1500.0 + 768.0, 1, 6, 1, 20, 12, 42)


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
    print('%d of %d dispersion tests passed' % (len(TESTS) - failures, len(TESTS)))
    print('FAIL' if failures else 'PASS')
    sys.exit(1 if failures else 0)


if __name__ == '__main__':
    main()
