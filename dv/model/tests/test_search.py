#!/usr/bin/env python3
import os
import sys
import traceback

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..'))

from kfs_model import chain, config, control, dispersion, regs, scenario, search  # noqa: E402
from kfs_model.common import Sizes  # noqa: E402

TESTS = []


def test(function):
    TESTS.append(function)
    return function


def check(condition, message):
    if not condition:
        raise AssertionError(message)


def expect_unsure(function, message):
    try:
        function()
    except control.Unsure:
        return
    raise AssertionError(message)


# HELPERS
RESTART = 1000


def loaded(enable=1, c=4, time_sum=1, bits=8):
    return {'enable': enable, 'c': c, 'S': time_sum, 'bits': bits}


def make_run(values=None, curve=None, points=1 << 12, c=4, time_sum=1, enable=1, count=None,
             end='after', records=None, restart=RESTART, **fields):
    """A search run with its records closing every S.N/8 cycles from RESTART.
    end='after' ends the run one cycle after the last record closes, as a STOP
    does, and end=None leaves it open."""
    channels = (points // 2) >> c
    if curve is None:
        curve = np.zeros(channels, dtype=np.int64)
    if values is None:
        values = np.zeros((records or 0, channels), dtype=np.int64)
    fields.setdefault('search_enable', 1)
    cfg = config.make(**fields)
    frame = points // 8
    closes = [restart + (t + 1) * time_sum * frame - 1 for t in range(len(values))]
    if end == 'after':
        end = closes[-1] + 1 if closes else restart + 1
    return search.Run(points, loaded(enable, c, time_sum), cfg, np.asarray(curve),
                      channels if count is None else count, restart, end, 3, values, closes)


def ramp_curve(channels, top=65535, bottom=0):
    return np.round(np.linspace(bottom, top, channels)).astype(np.int64)


def words_used(points, channels, trials, widths, largest, smallest):
    """Region words as the Admission note adds them up."""
    extra = max(2 ** (widths - 1) + 1, 8)
    rings = sum(-(-(int(big) - int(small) + extra) // 8) for big, small in zip(largest, smallest))
    return 2 * -(-channels // 25) + 2 * trials + rings


def port_cost(channels, groups, widths, largest, smallest):
    """X of the rate check."""
    total = groups * (channels + 32) + (groups + 1) * -(-channels // 25) + 64
    for big, small in zip(largest, smallest):
        total += 2 * ((int(big) - int(small)) // 8 + 2) + widths + 5
    return total


def end_delays(curve, k0, dk, trials):
    k = k0 + dk * np.arange(trials)
    ends = (k[:, None] * np.array([curve[0], curve[-1]])[None, :] + 32768) >> 16
    return ends.max(axis=1), ends.min(axis=1)


# SETTINGS AND ADMISSION
@test
def settings_clamp():
    clamped = search.settings(config.make(search_groups=0, search_widths=0))
    check(clamped['groups'] == 1 and clamped['widths'] == 1, 'zero fields clamp to one')
    clamped = search.settings(config.make(search_groups=31, search_widths=15))
    check(clamped['groups'] == 16 and clamped['widths'] == 8, 'large fields clamp')
    check(search.settings(config.make())['threshold'] == 0x800, 'default threshold 8.0')
    word = regs.compose_shadow('SEARCH_CONTROL', regs.RESET_CFG)
    check(word == 0x08040880, 'SEARCH_CONTROL reset value 0x%08X' % word)


@test
def reference_configuration_figures():
    points = 1 << 17
    curve = ramp_curve(4096)
    run = make_run(curve=curve, points=points, time_sum=2, search_groups=4, search_widths=8,
                   search_k0=0, search_dk=13)
    reason, layout, _ = search.admit(points, run.filterbank, run.cfg, curve, 4096)
    check(reason == search.ADMITTED, 'reference configuration refused (%d)' % reason)
    check(list(layout.largest) == [13 * d for d in range(64)], 'D_d = 13d')
    check(layout.value_words == 164 and layout.words == 4792, 'words %d' % layout.words)
    check(int(layout.rmw.sum()) == 3376, 'sum of n_d %d' % layout.rmw.sum())
    check(layout.cost == 24980 and layout.budget == 491310, 'X %d' % layout.cost)
    check(layout.walk_bound == 26648, 'walk bound %d' % layout.walk_bound)
    run = make_run(curve=curve, points=points, time_sum=1, search_groups=4, search_widths=8,
                   search_k0=0, search_dk=13)
    reason, layout, _ = search.admit(points, run.filterbank, run.cfg, curve, 4096)
    check(reason == search.RATE and layout.budget == 245550, 'S = 1 refused for its rate')


@test
def heaviest_test_configurations():
    # the Sizes table: V = N/32, a curve from 0 to 65,535 and k_0 = 0
    table = [(12, 1, 1, 4, 1, 15, 84, 460, 7392, 493),
             (12, 2, 2, 4, 1, 31, 188, 914, 14656, 978),
             (13, 1, 1, 3, 13, 195, 272, 942, 15104, 1007),
             (13, 2, 3, 5, 1, 47, 382, 1884, 30176, 2012),
             (13, 2, 1, 8, 10, 150, 470, None, None, None)]
    for log2_points, time_sum, groups, widths, dk, largest, words, cost, load, bound in table:
        points = 1 << log2_points
        channels = points // 32
        curve = ramp_curve(channels)
        run = make_run(curve=curve, points=points, time_sum=time_sum, search_groups=groups,
                       search_widths=widths, search_dk=dk)
        reason, layout, _ = search.admit(points, run.filterbank, run.cfg, curve, channels)
        name = '2^%d at S = %d' % (log2_points, time_sum)
        check(reason == search.ADMITTED, '%s refused (%d)' % (name, reason))
        check(layout.largest.max() == largest and layout.words == words,
              '%s: delays to %d, %d words' % (name, layout.largest.max(), layout.words))
        if cost is not None:
            check(layout.cost == cost and 16 * (layout.cost + 2) == load
                  and layout.walk_bound == bound, '%s: X %d, walk bound %d'
                  % (name, layout.cost, layout.walk_bound))
    # searches that fit and fail the rate check, and the S = 3 load of the run-end cases
    for log2_points, time_sum, words, load, reason in ((12, 2, 204, 22016, search.RATE),
                                                       (13, 2, 214, 30608, search.RATE),
                                                       (12, 3, 204, 22016, search.ADMITTED)):
        points = 1 << log2_points
        curve = ramp_curve(points // 32)
        run = make_run(curve=curve, points=points, time_sum=time_sum, search_groups=4,
                       search_widths=1, search_dk=0)
        found, layout, _ = search.admit(points, run.filterbank, run.cfg, curve, points // 32)
        check(found == reason and layout.words == words and 16 * (layout.cost + 2) == load,
              '2^%d, N_DM 64, W 1 at S = %d: reason %d, %d words, 16(X + 2) = %d'
              % (log2_points, time_sum, found, layout.words, 16 * (layout.cost + 2)))


def reason_of(run):
    return search.process(run).reason


@test
def refusal_reasons_in_order():
    channels = 128
    curve = ramp_curve(channels)
    good = dict(curve=curve, search_groups=1, search_widths=4, search_dk=4, time_sum=2)
    check(reason_of(make_run(**good)) == search.ADMITTED, 'the base case is admitted')
    check(reason_of(make_run(**dict(good, enable=0))) == search.FILTERBANK, 'filterbank off')
    check(reason_of(make_run(**dict(good, c=3))) == search.FILTERBANK, 'C = 8')
    # a count for another V fails before the curve would be read
    check(reason_of(make_run(**dict(good, count=64))) == search.CHANNELS, 'count')
    bumpy = curve.copy()
    bumpy[60] = bumpy[62]
    check(reason_of(make_run(**dict(good, curve=bumpy))) == search.CURVE, 'not monotonic')
    check(reason_of(make_run(**dict(good, curve=curve[::-1].copy()))) == search.ADMITTED,
          'a decreasing curve is admitted')
    flat = np.full(channels, 500)
    check(reason_of(make_run(**dict(good, curve=flat))) == search.ADMITTED, 'a flat curve')
    switching = dict(good, diode_enable=1, diode_period=64, diode_on=32)
    check(reason_of(make_run(**switching)) == search.DIODE, 'switching diode')
    for on, period in ((0, 64), (64, 64), (70, 64), (5, 0)):
        steady = dict(good, diode_enable=1, diode_period=period, diode_on=on)
        check(reason_of(make_run(**steady)) == search.ADMITTED,
              'diode on %d of %d does not switch' % (on, period))
    # every check fails here, and the first one is reported
    worst = dict(switching, curve=bumpy, count=64, c=3)
    check(reason_of(make_run(**worst)) == search.FILTERBANK, 'first failing check')
    check(reason_of(make_run(**dict(worst, c=4))) == search.CHANNELS, 'second check')
    check(reason_of(make_run(**dict(worst, c=4, count=None))) == search.CURVE, 'third check')
    check(reason_of(make_run(**dict(worst, c=4, count=None, curve=curve))) == search.DIODE,
          'fourth check')
    check(search.process(make_run(**dict(good, search_enable=0))).reason is None,
          'no admission with the search off')


@test
def refusal_delay_boundary():
    # u = 65535 everywhere gives D = m = k for k up to 32,768, one word of ring
    flat = np.full(128, 65535)
    for k0, reason in ((4095, search.ADMITTED), (4096, search.DELAY)):
        run = make_run(curve=flat, search_groups=1, search_widths=1, search_k0=k0, search_dk=0)
        result = search.process(run)
        check(result.reason == reason, 'k_0 %d: reason %r' % (k0, result.reason))
    ramp = ramp_curve(128)
    for k0, reason in ((4080, search.FIT), (4081, search.DELAY)):
        run = make_run(curve=ramp, search_groups=1, search_widths=1, search_k0=k0, search_dk=1)
        check(reason_of(run) == reason, 'D_15 = %d: reason %r' % (k0 + 15, reason_of(run)))


def boundary_cases(points, channels, time_sum, widths, target):
    """(k_0, dk) of the configurations on each side of the region limit or of the
    rate limit, the other check passing: words or 16(X + 2) as near the limit as
    the grid of k_0 and dk gets, at or below it (inside) and above it (outside)."""
    curve = ramp_curve(channels)
    region = 15 * points // 256
    budget = 15 * (time_sum * points // 8 - 14)
    inside = outside = None
    for dk in range(0, 40):
        for k0 in range(0, 200):
            largest, smallest = end_delays(curve, k0, dk, 16)
            words = words_used(points, channels, 16, widths, largest, smallest)
            load = 16 * (port_cost(channels, 1, widths, largest, smallest) + 2)
            if target == 'fit' and load <= budget:
                value, limit = words, region
            elif target == 'rate' and words <= region:
                value, limit = load, budget
            else:
                continue
            if value <= limit and (inside is None or value > inside[0]):
                inside = (value, k0, dk)
            if value > limit and (outside is None or value < outside[0]):
                outside = (value, k0, dk)
    return curve, {'inside': inside, 'outside': outside}


@test
def refusal_fit_boundary():
    points, channels = 1 << 12, 128
    curve, found = boundary_cases(points, channels, 2, 1, 'fit')
    # with W = 1 the word count is even, so 240 and 242 are the nearest
    check(found['inside'][0] == 240 and found['outside'][0] == 242, 'words %s' % found)
    for side, reason in (('inside', search.ADMITTED), ('outside', search.FIT)):
        words, k0, dk = found[side]
        run = make_run(curve=curve, time_sum=2, search_groups=1, search_widths=1, search_k0=k0,
                       search_dk=dk)
        result = search.process(run)
        print('  FIT %s: k_0 %d, dk %d, %d of 240 words' % (side, k0, dk, words))
        check(result.reason == reason and result.layout.words == words,
              'FIT %s: reason %d' % (side, result.reason))


@test
def refusal_rate_boundary():
    points, channels = 1 << 12, 128
    curve, found = boundary_cases(points, channels, 1, 1, 'rate')
    # X is even here, so X = 464 is the largest that the budget of 7,470 admits
    check(found['inside'][0] == 7456 and found['outside'][0] > 7470, 'rate %s' % found)
    for side, reason in (('inside', search.ADMITTED), ('outside', search.RATE)):
        load, k0, dk = found[side]
        run = make_run(curve=curve, search_groups=1, search_widths=1, search_k0=k0, search_dk=dk)
        result = search.process(run)
        print('  RATE %s: k_0 %d, dk %d, 16(X + 2) = %d of 7,470' % (side, k0, dk, load))
        check(result.reason == reason and 16 * (result.layout.cost + 2) == load,
              'RATE %s: reason %d' % (side, result.reason))


@test
def undefined_curve_entry_stops_the_model():
    curve = {o: 100 for o in range(128) if o != 77}
    run = make_run(search_groups=1, search_widths=1)
    run.curve = curve
    try:
        search.process(run)
    except ValueError as error:
        check('77' in str(error), 'names the entry')
        return
    raise AssertionError('an unwritten curve entry is used')


# DEDISPERSED SERIES
def random_curve(rng, channels, decreasing, smallest):
    u = np.sort(rng.integers(smallest, 65536, channels))
    u[0] = smallest
    return u[::-1].copy() if decreasing else u


@test
def series_against_brute_force_and_rings():
    rng = np.random.default_rng(11)
    cases = [(False, 0, 1, 3, 7), (True, 0, 2, 1, 5), (False, 9000, 3, 5, 3),
             (True, 20000, 8, 2, 9), (False, 0, 4, 0, 0), (True, 40000, 6, 11, 2)]
    for decreasing, smallest, widths, k0, dk in cases:
        channels = 40
        records = 70
        u = random_curve(rng, channels, decreasing, smallest)
        scales = k0 + dk * np.arange(16)
        values = rng.integers(0, 256, (records, channels))
        table = search.delay_table(u, scales)
        direct = search.series(values, table, records - 1)
        brute = dispersion.dedisperse(values, dispersion.delays(u, scales))
        walked = search.accumulate(values, u, scales, widths)
        for d in range(16):
            check(direct[d].first == brute[d].first, 'first output time of trial %d' % d)
            check(np.array_equal(direct[d].values, brute[d].values), 'series of trial %d' % d)
            samples = walked[d]
            check([x for _, _, x, _ in samples] == list(brute[d].values),
                  'ring sums of trial %d' % d)
            for index, (t_in, t, _, history) in enumerate(samples):
                check(t_in - t == table[d].max(), 'completion walk of trial %d' % d)
                for k, value in history.items():
                    check(value == samples[index - (1 << k)][2],
                          'history x[t - %d] of trial %d at t %d' % (1 << k, d, t))
        print('  %s curve from u = %d, W = %d, k_0 %d, dk %d: trial 15 delays %d to %d'
              % ('decreasing' if decreasing else 'increasing', smallest, widths, k0, dk,
                 table[15].min(), table[15].max()))


@test
def ring_of_the_note_is_the_smallest():
    # delays 0 to 14 in steps of one, so every bin of a walk's span gets a run
    u = ramp_curve(30)
    scales = np.array([14])
    table = search.delay_table(u, scales)
    check(table.min() == 0 and table.max() == 14 and len(np.unique(table)) == 15, 'delays')
    values = np.random.default_rng(3).integers(0, 256, (80, 30))
    truth = dispersion.dedisperse(values, table)[0].values
    for widths in (3, 5):
        span = 14 + (1 << (widths - 1))
        for size, intact in ((span + 1, True), (span, False)):
            samples = search.accumulate(values, u, scales, widths, ring_bins=size)[0]
            history = all(value == samples[i - (1 << k)][2]
                          for i, (_, _, _, reads) in enumerate(samples)
                          for k, value in reads.items())
            check([x for _, _, x, _ in samples] == list(truth), 'sums with %d bins' % size)
            check(history == intact, 'W = %d, %d bins: history intact %r' % (widths, size, history))


@test
def walk_leaves_each_word_once():
    u = ramp_curve(30)
    scales = np.array([14])
    values = np.random.default_rng(5).integers(0, 256, (60, 30))
    # the note's ring for W = 1 is 24 bins, and the walk then leaves each word once
    search.accumulate(values, u, scales, 1)
    # a ring of 16 bins, which E_W = 2 instead of 8 would give, wraps back into the
    # word where the walk began
    try:
        search.accumulate(values, u, scales, 1, ring_bins=16)
    except search.WalkError as error:
        print('  16 bins: %s' % error)
        return
    raise AssertionError('a ring of 16 bins was walked without a word visited twice')


# BOXCAR SEARCH
@test
def running_sums_against_boxcar():
    rng = np.random.default_rng(4)
    for widths in (1, 3, 8):
        x = rng.integers(0, 1 << 20, 300)
        samples = search.search_trial(dispersion.Series(-5, x), widths, 4, 0x800)
        sums = dispersion.boxcar(dispersion.Series(-5, x), widths)
        for k in range(widths):
            check([s.sums[k] for s in samples] == list(sums[k]), 'B_%d at W = %d' % (k, widths))
        check(samples[-1].count == 299 and samples[0].t == -5, 'counts and times')


@test
def baseline_spread_start_up():
    # worked by hand with a = 2: X = 256x, rho rounds half up
    samples = search.search_trial(dispersion.Series(0, np.array([10, 14, 6, 10, 10])), 2, 2, 0)
    expect = [(0, 0), (2560, 0), (3072, 1024), (2304, 1280), (2368, 768)]
    check([(s.mu, s.sigma) for s in samples] == expect,
          'mu, sigma %s' % [(s.mu, s.sigma) for s in samples])
    check([s.sums for s in samples[:4]] == [(10, 10), (14, 24), (6, 20), (10, 16)], 'B_0, B_1')
    # n = 3: e_0 = 2560 - 2304, e_1 = 4096 - 4608 clamps to 0
    check(samples[3].scores == (256, 0) and samples[3].width == 0, 'scores at n = 3')
    trial = search.Trial(1, 2, 0)
    for x in (10, 14, 6, 10):
        trial.step(0, x, None)
    # n = 4 reaches 2^a: h = min(2, floor(log2 5)) = 2 for mu and 2 for sigma
    check(trial.count == 4 and (trial.mu, trial.sigma) == (2368, 768), 'state after four')
    trial.step(0, 30, None)
    check((trial.mu, trial.sigma) == (2368 + 1328, 768 + (5312 - 768 + 2) // 4),
          'exponential averages %d %d' % (trial.mu, trial.sigma))


@test
def averages_round_half_up():
    check([search.rho(v, h) for v, h in ((5, 1), (-5, 1), (7, 2), (6, 2), (-6, 2), (-7, 2), (9, 0))]
          == [3, -2, 2, 2, -1, -2, 9], 'rho')
    # with a of 8 or less every term is a multiple of 2^8 and rho divides exactly,
    # so the rounding shows only from a = 9 on
    trial = search.Trial(1, 10, 0)
    trial.count, trial.mu, trial.sigma = 5000, 1000, 10
    trial.step(0, 7, None)
    # X - mu = 1792 - 1000 = 792 and |X - mu| - sigma = 782, both over 2^10
    check((trial.mu, trial.sigma) == (1001, 11), 'mu %d sigma %d' % (trial.mu, trial.sigma))


@test
def warm_up_edge():
    # a = 1 and W = 2 need n >= 2 + 2 = 4 completed samples before a pass
    x = np.array([5, 5, 5, 5, 200, 5, 5, 200, 5])
    for late, expect in ((3, False), (4, True)):
        series = x.copy()
        series[4] = 5
        series[late] = 200
        samples = search.search_trial(dispersion.Series(0, series), 2, 1, 0x100)
        check(samples[late].count == late and samples[late].passed == expect,
              'pulse at n = %d passed %r' % (late, samples[late].passed))
        check(not any(s.passed for s in samples[:late]), 'nothing passes before the pulse')


@test
def width_ties_take_the_smallest():
    trial = search.Trial(3, 4, 0)
    trial.count, trial.mu, trial.sigma = 100, 512, 256
    # earlier samples x[t-1..t-4] = 2, 4, 4, 3
    trial.running = [0, 2 + 4, 2 + 4 + 4 + 3]
    history = {1: 4, 2: 3}
    sample = trial.step(0, 6, history.get)
    check(sample.sums == (6, 8, 16), 'sums %s' % (sample.sums,))
    check(sample.scores == (1024, 724, 1024), 'scores %s' % (sample.scores,))
    check(sample.width == 0 and sample.score == 1024, 'tie of k = 0 and 2 goes to k = 0')


@test
def threshold_and_zero_spread():
    trial = search.Trial(1, 0, 0x800)
    trial.count, trial.mu, trial.sigma = 50, 256 * 100, 256
    # s = 256 x 8 is not above T.sigma = 8 x 256 x 256 / 256
    check(not trial.step(0, 108, None).passed, 'equal to the threshold')
    trial.count, trial.mu, trial.sigma = 50, 256 * 100, 256
    check(trial.step(0, 109, None).passed, 'one above the threshold')
    trial.count, trial.mu, trial.sigma = 50, 256 * 100, 0
    check(trial.step(0, 101, None).passed, 'sigma 0 passes any positive score')
    trial.count, trial.mu, trial.sigma = 50, 256 * 100, 0
    sample = trial.step(0, 100, None)
    check(sample.score == 0 and not sample.passed, 'a zero score never passes')
    trial.count, trial.mu, trial.sigma = 50, 256 * 100, 10
    sample = trial.step(0, 40, None)
    check(sample.score == 0 and not sample.passed, 'a negative score clamps to 0')


@test
def selection_order_and_ties():
    a = search.Candidate(3, 0, 100, 10, 0)
    b = search.Candidate(1, 0, 200, 20, 0)
    c = search.Candidate(2, 0, 201, 20, 0)
    check(search.select([a, b]) == b, 'equal s/sigma goes to the lower trial')
    check(search.select([a, b, c]) == c, 'a better later trial replaces')
    zero_low = search.Candidate(5, 0, 1, 0, 0)
    zero_high = search.Candidate(4, 0, 7, 0, 0)
    check(search.select([a, zero_low]) == zero_low, 'sigma 0 beats sigma > 0')
    check(search.select([zero_low, zero_high]) == zero_high, 'two sigma 0 scores tie')
    check(search.select([]) is None, 'no candidate')


# MERGE AND PUSHES
def candidate(trial, score, sigma=1, spectrum=0, width=0):
    return search.Candidate(trial, width, score, sigma, spectrum)


@test
def merge_steps():
    holder = search.Holder(2)
    check(holder.merge(None) is None and holder.held is None, 'nothing held')
    check(holder.merge(candidate(4, 10)) is None, 'step 3')
    check((holder.merged, holder.quiet) == (1, 0), 'm 1 q 0')
    check(holder.merge(candidate(5, 9)) is None and (holder.merged, holder.quiet) == (2, 1),
          'step 2 with a worse candidate')
    check(holder.merge(candidate(6, 12)) is None and holder.held.trial == 6
          and (holder.merged, holder.quiet) == (3, 0), 'step 1 replaces')
    check(holder.merge(None) is None and (holder.merged, holder.quiet) == (3, 1), 'quiet sample')
    entry = holder.merge(candidate(7, 12))
    check(entry == search.Entry(0, 6, 4, 12, 1, 0), 'step 4 pushes at q = H_c: %s' % (entry,))
    check(holder.held is None, 'nothing held after the push')
    check(holder.merge(candidate(8, 1)) is None and holder.merged == 1, 'a new candidate')

    holder = search.Holder(0)
    for trial in (1, 2):
        entry = holder.merge(candidate(trial, 5))
        check(entry is not None and entry.trial == trial and entry.merged == 1,
              'H_c = 0 pushes each sample')
    check(holder.merge(None) is None, 'H_c = 0 with nothing passing')

    holder = search.Holder(255)
    for score in range(1, 301):
        holder.merge(candidate(1, score))
    check(holder.merged == 255 and holder.held.score == 300, 'm saturates')


@test
def entry_words():
    entry = search.Entry(0x123456789ABC, 0xC7, 0x5A, 0xDEADBEEF, 0xFFFFFFF, 7)
    words = entry.words()
    check(words == (0x56789ABC, 0x5AC71234, 0xDEADBEEF, 0x7FFFFFFF), 'words %s'
          % [hex(w) for w in words])
    check(search.Entry.from_words(words) == entry, 'round trip')


def step_run(values, hold=0, threshold=0x100, shift=0, widths=1, end='after', curve=None):
    channels = 128
    if curve is None:
        curve = np.zeros(channels, dtype=np.int64)
    return make_run(values=values, curve=curve, search_groups=1, search_widths=widths,
                    search_shift=shift, search_hold=hold, search_threshold=threshold,
                    search_k0=0, search_dk=0, end=end)


def flat_values(records, pulses, level=1):
    values = np.full((records, 128), level, dtype=np.int64)
    for t, height in pulses.items():
        values[t, 0] += height
    return values


@test
def pushes_at_their_cycles():
    # every trial has delay 0 and a = 0, so the baseline is the previous sample,
    # and the pulse at t = 5 passes in all 16 trials, trial 0 kept
    values = flat_values(12, {5: 50})
    result = search.process(step_run(values, hold=2))
    frame = 512
    closes = [RESTART + (t + 1) * frame - 1 for t in range(12)]
    check(result.candidates[5] is not None and result.candidates[5].trial == 0, 'P of t = 5')
    check([t for t, c in result.candidates.items() if c is not None] == [5], 'one passing sample')
    check(len(result.pushes) == 1, 'one push %s' % result.pushes)
    cycle, entry, cause = result.pushes[0]
    # merged at the close of record 6 + 1, quiet for records 7 and 8, pushed a cycle later
    check(cycle == closes[8] + 2 and cause == 'hold', 'push cycle %d' % cycle)
    check(entry.spectrum == 3 + 5 and entry.merged == 1 and entry.width == 0, 'entry %s' % (entry,))
    check(entry.score == 50 * 256 and entry.sigma == 0, 'score of 50 over a flat baseline')


@test
def spectrum_before_the_run_wraps():
    # u = 65,535 everywhere and k = 20 give D = m = 20, so t_0 = -20 and the
    # sample of record 5 is output time -15, spectrum 3 - 15 modulo 2^48
    values = flat_values(12, {5: 50})
    run = step_run(values, hold=0, curve=np.full(128, 65535))
    run.cfg['search_k0'] = 20
    result = search.process(run)
    check(result.table.min() == 20 and result.series[0].first == -20, 'm_d = 20')
    entry = result.pushes[0][1]
    check(entry.spectrum == (1 << 48) - 12, 'spectrum 0x%X' % entry.spectrum)
    check(search.Entry.from_words(entry.words()).spectrum == entry.spectrum, 'in the words')


@test
def run_end_push_and_last_record():
    values = flat_values(12, {9: 50})
    result = search.process(step_run(values, hold=5))
    check(len(result.pushes) == 1 and result.pushes[0][2] == 'run end', 'run-end push')
    check(result.pushes[0][0] == result.end + 2, 'in cycle E + 2')
    # the last record is never merged, so a pulse in it is not seen
    result = search.process(step_run(flat_values(12, {11: 50}), hold=5))
    check(result.pushes == [] and 11 not in result.candidates, 'last record not merged')
    result = search.process(step_run(flat_values(12, {10: 50}), hold=5))
    check(len(result.pushes) == 1 and result.pushes[0][0] == result.end + 2,
          'merged at E and pushed at the run end')
    # a push at q = H_c from the merge in cycle E falls in E + 1 and empties H
    result = search.process(step_run(flat_values(12, {10: 50}), hold=0))
    check([(c - result.end, cause) for c, _, cause in result.pushes] == [(1, 'hold')],
          'H_c = 0 push in E + 1')
    result = search.process(step_run(flat_values(12, {9: 50}), hold=5, end=None))
    check(result.pushes == [], 'no run end, no push')


@test
def warm_up_restarts_with_each_run():
    values = flat_values(20, {3: 50, 12: 50})
    result = search.process(step_run(values, shift=2, widths=2, hold=0))
    # 2^2 + 2^1 = 6 samples before a pass
    check([t for t, c in result.candidates.items() if c is not None] == [12], 'warm-up of 6')


# QUEUE AND REGISTERS
class Pushes:
    def __init__(self, pushes):
        self.pushes = pushes
        self.restart = 0
        self.reason = None


def entry(n):
    return search.Entry(n, n % 256, 1, n, n, n % 8)


@test
def queue_full_drops_and_pops():
    pushes = [(100 + i, entry(i), 'hold') for i in range(66)]
    pushes.append((300, entry(90), 'hold'))
    pushes.append((400, entry(91), 'hold'))
    registers = search.Registers([Pushes(pushes)], [], [])
    check(registers.read(100, 'CANDIDATE_LEVEL') == 0, 'level counts a push from the next cycle')
    check(registers.read(101, 'CANDIDATE_LEVEL') == 1, 'one entry')
    check(registers.read(101, 'CANDIDATE_DATA0') == 0, 'head is entry 0')
    check(registers.read(200, 'CANDIDATE_LEVEL') == 64, 'full')
    check(registers.read(200, 'STAT_CANDIDATES_DROPPED') == 2, 'two drops')
    check(registers.read(200, 'CANDIDATE_DATA3') == entry(0).words()[3], 'word 3 of the head')
    check(registers.read(201, 'CANDIDATE_DATA0') == 1, 'next entry from a + 1')
    # pop and push in cycle 300 with the queue full: nothing dropped
    registers.read(290, 'CANDIDATE_DATA3')
    registers.read(298, 'CANDIDATE_LEVEL')
    check(registers.read(299, 'CANDIDATE_LEVEL') == 62, 'two popped')
    for cycle in (300, 302):
        registers.read(cycle, 'CANDIDATE_DATA3')
    check(registers.read(303, 'CANDIDATE_LEVEL') == 61, 'push in the pop cycle accepted')
    check(registers.read(303, 'STAT_CANDIDATES_DROPPED') == 2, 'no further drop')
    # entries 0 to 63 were accepted, 64 and 65 dropped
    check(registers.read(303, 'CANDIDATE_DATA0') == 4, 'order kept')

    pushes = [(10 + i, entry(i), 'hold') for i in range(64)] + [(200, entry(99), 'hold')]
    registers = search.Registers([Pushes(pushes)], [], [])
    check(registers.read(200, 'CANDIDATE_DATA3') == entry(0).words()[3], 'pop in 200')
    check(registers.read(201, 'CANDIDATE_LEVEL') == 64 and
          registers.read(201, 'STAT_CANDIDATES_DROPPED') == 0, 'full queue stays full')


@test
def queue_empty_reads():
    registers = search.Registers([Pushes([(50, entry(7), 'hold')])], [], [])
    for word in range(4):
        check(registers.read(10 + word, 'CANDIDATE_DATA%d' % word) == 0, 'empty word %d' % word)
    check(registers.read(50, 'CANDIDATE_DATA3') == 0, 'a push in the read cycle is not seen')
    check(registers.read(51, 'CANDIDATE_LEVEL') == 1, 'and is accepted')
    check(registers.read(52, 'CANDIDATE_DATA0') == 7, 'as the head')
    check(registers.irq(51) == search.IRQ_CANDIDATE and registers.irq(50) == 0, 'CANDIDATE bit')


@test
def queue_consecutive_pops_and_reset():
    pushes = [(10 + i, entry(i), 'hold') for i in range(5)] + [(700, entry(50), 'hold')]
    registers = search.Registers([Pushes(pushes)], [500], [(40, search.IRQ_CANDIDATE)])
    check([registers.read(30 + i, 'CANDIDATE_DATA3') for i in range(3)]
          == [entry(i).words()[3] for i in range(3)], 'pops on consecutive accesses')
    check(registers.irq(41) == 0, 'cleared')
    check(registers.read(499, 'CANDIDATE_LEVEL') == 2, 'two left')
    check(registers.read(600, 'CANDIDATE_LEVEL') == 0, 'reset empties the queue')
    check(registers.read(701, 'CANDIDATE_LEVEL') == 1 and registers.irq(701), 'pushes after it')


@test
def status_and_refusal_bits():
    run = make_run(curve=ramp_curve(128), search_groups=1, search_widths=4, search_dk=4,
                   records=10, time_sum=2)
    admitted = search.process(run)
    check(admitted.reason == search.ADMITTED, 'admitted')
    bound = RESTART + 128 + 16 + 32
    check(admitted.verdict_bound == bound, 'bound %d' % admitted.verdict_bound)
    registers = search.Registers([admitted], [], [])
    check(registers.read(RESTART + 1, 'SEARCH_STATUS') == 0, 'in the restart mark cycle')
    expect_unsure(lambda: registers.read(RESTART + 2, 'SEARCH_STATUS'), 'after the mark')
    expect_unsure(lambda: registers.read(bound, 'SEARCH_STATUS'), 'verdict bound')
    check(registers.read(bound + 1, 'SEARCH_STATUS') == search.STATUS_SEARCHING, 'searching')
    check(registers.read(admitted.end + 1, 'SEARCH_STATUS') == 1, 'to the run_end mark')
    check(registers.read(admitted.end + 2, 'SEARCH_STATUS') == 0, 'not after it')

    refused = search.process(make_run(curve=ramp_curve(128), count=64, search_groups=1,
                                      records=10))
    registers = search.Registers([refused], [], [(bound + 5, search.IRQ_SEARCH_REFUSED)])
    check(registers.read(bound + 1, 'SEARCH_STATUS') == 0x22, 'REFUSED and CHANNELS')
    check(registers.read(refused.end + 9, 'SEARCH_STATUS') == 0x22, 'held after the run end')
    expect_unsure(lambda: registers.irq(bound), 'refusal event window')
    check(registers.irq(bound + 1) == search.IRQ_SEARCH_REFUSED, 'refused bit')
    check(registers.irq(bound + 6) == 0, 'cleared')
    registers = search.Registers([refused], [refused.end + 20], [])
    check(registers.read(refused.end + 30, 'SEARCH_STATUS') == 0, 'reset clears the status')
    check(registers.irq(refused.end + 30) == 0, 'and the bit')

    early = make_run(curve=ramp_curve(128), count=64, search_groups=1, end=RESTART + 50)
    registers = search.Registers([search.process(early)], [], [])
    expect_unsure(lambda: registers.read(bound + 100, 'SEARCH_STATUS'),
                  'run end during the admission')
    expect_unsure(lambda: registers.irq(bound + 100), 'refusal that may not come')

    # a commit to a refused run: the old run reads SEARCHING in the restart mark
    # cycle E + 1, and the new one nothing until its verdict
    second = search.process(make_run(curve=ramp_curve(128), count=64, search_groups=1,
                                     records=10, restart=admitted.end))
    registers = search.Registers([admitted, second], [], [])
    check(registers.read(admitted.end + 1, 'SEARCH_STATUS') == 1, 'old run in E + 1')
    expect_unsure(lambda: registers.read(admitted.end + 2, 'SEARCH_STATUS'), 'new run')
    check(registers.read(second.verdict_bound + 1, 'SEARCH_STATUS') == 0x22, 'new verdict')
    off = make_run(curve=ramp_curve(128), records=10, search_enable=0, restart=admitted.end)
    registers = search.Registers([admitted, search.process(off)], [], [])
    check(registers.read(admitted.end + 2, 'SEARCH_STATUS') == 0, 'search off reads 0')


# CHAIN LEVEL
def chain_timeline(case):
    result = chain.run_case(case)
    reads = [(a, regs.name_of(e[2]), e) for a, e in zip(result.plan.access, result.timeline)]
    return result, reads


def search_case(log2_points=12, seed=2, curve=None, count=None, **fields):
    p = scenario.Scenario()
    p.size(log2_points)
    p.seed(seed)
    p.noise(rms=20)
    channels = p.points // 32
    if curve is None:
        curve = dispersion.delay_curve(log2_points, 4, 1500.0)
    p.fb_table(gain=477, offset=0, entries=channels)
    end = p.search_curve(0, curve, count=count)
    settings = dict(fb_enable=1, fb_channel_log2=4, fb_time_sum=2, fb_bits=0, fb_shift=16,
                    search_enable=1, search_groups=1, search_widths=4, search_shift=3,
                    search_hold=4, search_dk=6)
    settings.update(fields)
    p.configure(end, **settings)
    p.start(end + 100)
    return p, end + 100


@test
def chain_curve_window_and_count():
    p, start = search_case()
    curve = dispersion.delay_curve(12, 4, 1500.0)
    p.read(start - 60, 'SEARCH_CURVE_COUNT')
    p.write(start - 50, 'SEARCH_CURVE_INDEX', 5)
    p.read(start - 48, 'SEARCH_CURVE_DATA')
    p.read(start - 30, 'SEARCH_CURVE_INDEX')
    p.at_spectrum(6, 0, 'W', 'SEARCH_CURVE_DATA', 7)
    p.at_spectrum(6, 20, 'W', 'SEARCH_CURVE_COUNT', 7)
    p.at_spectrum(6, 40, 'R', 'SEARCH_CURVE_DATA')
    p.at_spectrum(8, 0, 'stop')
    p.at_spectrum(8, 600, 'R', 'SEARCH_CURVE_COUNT')
    p.run(start + 14 * p.frame_cycles)
    result, reads = chain_timeline(p.build())
    values = {}
    errors = {}
    for access, name, entry in reads:
        values.setdefault(name, []).append(entry[3] if entry[1] == 'R' else None)
        errors.setdefault(name, []).append('E' in entry[4:] if entry[1] == 'W' else
                                           'E' in entry[5:])
    counts = [v for v in values['SEARCH_CURVE_COUNT'] if v is not None]
    check(counts == [128, 128], 'count read back %s' % counts)
    data = [v for v in values['SEARCH_CURVE_DATA'] if v is not None]
    # the refused write leaves the index, so the read after it returns entry 6
    check(data == [int(curve[5]), int(curve[6])], 'curve reads %s' % data)
    check(values['SEARCH_CURVE_INDEX'][-1] == 6, 'index after a read')
    check(errors['SEARCH_CURVE_DATA'][-2] and errors['SEARCH_CURVE_COUNT'][-2],
          'writes while running refused')
    check(not any(errors['SEARCH_CURVE_DATA'][:-2]), 'writes while stopped accepted')


@test
def chain_curve_writes_after_idle():
    def count_write(line):
        p, start = search_case()
        p.at_spectrum(8, 0, 'stop')
        p.run(start + 20 * p.frame_cycles)
        plan = control.plan(p.build(), Sizes(12))
        idle = plan.runs[0]['idle']
        if line is None:
            return idle - plan.offset
        p.write(line, 'SEARCH_CURVE_COUNT', 9)
        plan = control.plan(p.build(), Sizes(12))
        writes = [(a - idle, 'E' in e[4:]) for a, e in zip(plan.access, plan.timeline)
                  if regs.name_of(e[2]) == 'SEARCH_CURVE_COUNT' and e[1] == 'W']
        return writes[-1]

    # the chain is first stopped and idle in the drain's idle cycle i
    idle = count_write(None)
    check(count_write(idle - 2) == (-1, True), 'write in i - 1 refused')
    check(count_write(idle - 1) == (0, False), 'write in i accepted')


@test
def chain_refusal_status_and_interrupt():
    p, start = search_case(count=64)
    # the restart frame_start of spectrum 3 reaches the filterbank 1,097 cycles
    # after its pin beat, and the verdict bound is 176 cycles later
    p.at_spectrum(6, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(6, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(8, 0, 'stop')
    p.at_spectrum(14, 0, 'R', 'SEARCH_STATUS')
    p.run(start + 16 * p.frame_cycles)
    result, reads = chain_timeline(p.build())
    status = [e[3] for _, name, e in reads if name == 'SEARCH_STATUS']
    irq = [(e[3], e[4]) for _, name, e in reads if name == 'IRQ_STATUS']
    check(status == [0x22, 0x22], 'SEARCH_STATUS %s' % status)
    check(irq[0][0] & search.IRQ_SEARCH_REFUSED and irq[0][1] & search.IRQ_SEARCH_REFUSED,
          'SEARCH_REFUSED read and compared')
    check(result.search[0].reason == search.CHANNELS and result.search[0].pushes == [],
          'refused run searches nothing')
    check(result.stats['STAT_CANDIDATES_DROPPED'] == 0, 'drop counter listed')

    p, start = search_case(count=64)
    p.at_spectrum(5, 100, 'R', 'SEARCH_STATUS')
    p.run(start + 8 * p.frame_cycles)
    expect_unsure(lambda: chain.run_case(p.build()), 'status read before the verdict bound')


@test
def chain_queue_fills_and_drops():
    # T = 0, a = 0 and H_c = 0 push nearly every time sample
    p, start = search_case(search_widths=1, search_shift=0, search_hold=0, search_threshold=0)
    stop = 3 + 2 * 220
    p.at_spectrum(stop, 40, 'stop')
    p.at_spectrum(stop + 10, 0, 'queue')
    p.at_spectrum(stop + 10, 2000, 'queue', entries=2)
    p.at_spectrum(stop + 10, 2100, 'R', 'STAT_CANDIDATES_DROPPED')
    p.run(start + (stop + 20) * p.frame_cycles)
    result = chain.run_case(p.build())
    pushes = [entry for _, entry, _ in result.search[0].pushes]
    print('  %d pushes' % len(pushes))
    check(len(pushes) > 100, 'pushes')
    reads = [e[3] for a, e in zip(result.plan.access, result.timeline)
             if regs.name_of(e[2]).startswith('CANDIDATE_') or
             regs.name_of(e[2]) == 'STAT_CANDIDATES_DROPPED']
    check(reads[0] == 64 and len(reads) == 1 + 4 * 64 + 1 + 8 + 1, 'full queue read out')
    read_entries = [search.Entry.from_words(reads[1 + 4 * i:5 + 4 * i]) for i in range(64)]
    check(read_entries == pushes[:64], 'the first 64 pushes kept, none overwritten')
    check(reads[257:266] == [0] * 9, 'empty queue reads 0')
    check(reads[266] == len(pushes) - 64, 'drop counter read')
    check(result.stats['STAT_CANDIDATES_DROPPED'] == len(pushes) - 64, 'drop count at the end')
    check(not any(isinstance(e[3], tuple) for e in result.timeline), 'every read filled in')
    sys.path.insert(0, os.path.join(HERE, '..'))
    import gen_case
    import tempfile
    path = os.path.join(tempfile.mkdtemp(prefix='kfs_search_'), 'apb.txt')
    gen_case.write_apb(path, result.timeline)
    lines = [line.split() for line in open(path) if ' R 708 ' in line]
    check(lines and lines[0][3] == '40', 'CANDIDATE_LEVEL line in apb.txt %s' % lines[:1])


@test
def chain_reset_keeps_curve_clears_count_and_queue():
    p, start = search_case(search_widths=1, search_shift=0, search_hold=0, search_threshold=0)
    curve = dispersion.delay_curve(12, 4, 1500.0)
    frame = p.frame_cycles
    p.at_spectrum(240, 0, 'R', 'CANDIDATE_LEVEL')
    p.at_spectrum(240, 10, 'R', 'STAT_CANDIDATES_DROPPED')
    reset = start + 260 * frame
    p.reset(reset)
    # the setup is loaded again after the reset, PFB coefficients included
    after = reset + 100000
    p.read(after, 'CANDIDATE_LEVEL')
    p.read(after, 'SEARCH_STATUS')
    p.read(after, 'SEARCH_CURVE_COUNT')
    p.write(after, 'SEARCH_CURVE_INDEX', 3)
    p.read(after, 'SEARCH_CURVE_DATA')
    p.configure(after + 100, fb_enable=1, fb_channel_log2=4, fb_time_sum=2, fb_shift=16,
                search_enable=1, search_groups=1, search_widths=1, search_dk=6)
    p.start(after + 200)
    p.read(after + 200 + 20 * frame, 'SEARCH_STATUS')
    p.run(after + 200 + 24 * frame)
    result, reads = chain_timeline(p.build())
    values = [(name, e[3]) for _, name, e in reads if e[1] == 'R' and name in (
        'CANDIDATE_LEVEL', 'SEARCH_STATUS', 'SEARCH_CURVE_COUNT', 'SEARCH_CURVE_DATA',
        'STAT_CANDIDATES_DROPPED')]
    print('  %s' % values)
    check(values[0] == ('CANDIDATE_LEVEL', 64) and values[1][1] > 0, 'full queue before the reset')
    values = values[1:]
    check(values[1:] == [('CANDIDATE_LEVEL', 0), ('SEARCH_STATUS', 0), ('SEARCH_CURVE_COUNT', 0),
                         ('SEARCH_CURVE_DATA', int(curve[3])), ('SEARCH_STATUS', 0x22)],
          'after the reset')
    check(result.search[-1].reason == search.CHANNELS, 'refused for the count')
    check(result.stats['STAT_CANDIDATES_DROPPED'] == 0, 'the reset clears the counter')


def planted_case(trial, width, time, rms, records, seed, hold=4, readout=True, extra=None):
    log2_points, time_sum = 12, 2
    curve = dispersion.delay_curve(log2_points, 4, 1500.0)
    p, start = search_case(seed=seed, search_widths=5, search_shift=6, search_hold=hold,
                           search_dk=6)
    stop = 3 + time_sum * records
    if extra is not None:
        extra(p)
    p.at_spectrum(stop, 40, 'stop')
    if readout:
        p.at_spectrum(stop + 10, 0, 'queue')
    p.run(start + (stop + 20) * p.frame_cycles)
    plan = control.plan(p.build(), Sizes(log2_points))
    first = plan.runs[0]['start'] - plan.offset + 3 * p.frame_cycles
    lag = search.delay_table(curve, 6 * np.arange(16))
    p.dispersed_pulse(start_cycle=first, delays=lag[trial], time=time, width=width, rms=rms,
                      time_sum=time_sum)
    return p.build(), lag


@test
def chain_dispersed_pulse_found():
    trial, width, time = 9, 4, 100
    case, lag = planted_case(trial, width, time, rms=7, records=240, seed=17)
    result = chain.run_case(case)
    runs = result.search
    check(len(runs) == 1 and runs[0].reason == search.ADMITTED, 'one admitted run')
    run = runs[0]
    print('  %d records, %d of 240 words, walk bound %d of %d cycles'
          % (len(run.run.values), run.layout.words, run.layout.walk_bound, 2 * 512 - 14))
    # series against the brute force over the model's own filterbank values
    brute = dispersion.dedisperse(run.run.values[:-1], lag)
    for d in range(16):
        check(run.series[d].first == brute[d].first
              and np.array_equal(run.series[d].values, brute[d].values), 'series of trial %d' % d)
    event = dispersion.find_event(brute, 5)
    print('  float search: trial %d width %d time %d, S/N %.1f'
          % (event['trial'], event['width'], event['time'], event['snr']))
    check((event['trial'], event['width'], event['time']) == (trial, width, time), 'float search')

    entries = [entry for _, entry, _ in run.pushes]
    for cycle, entry, cause in run.pushes:
        print('  push in cycle %d (%s): spectrum %d trial %d width %d merged %d s/sigma %.1f'
              % (cycle, cause, entry.spectrum, entry.trial, 1 << entry.width, entry.merged,
                 entry.score / max(entry.sigma, 1)))
    best = max(entries, key=lambda e: e.score / max(e.sigma, 1))
    check((best.trial, 1 << best.width, best.spectrum) == (trial, width, 3 + 2 * time),
          'best candidate %s' % (best,))
    # the readout after the stop returns every entry in push order
    reads = [e[3] for a, e in zip(result.plan.access, result.timeline)
             if regs.name_of(e[2]).startswith('CANDIDATE_')]
    check(reads[0] == len(entries) and len(reads) == 1 + 4 * len(entries), 'readout size')
    read_entries = [search.Entry.from_words(reads[1 + 4 * i:5 + 4 * i])
                    for i in range(len(entries))]
    check(read_entries == entries, 'entries read back in order')
    check(result.stats['STAT_CANDIDATES_DROPPED'] == 0, 'no drops')


@test
def chain_commit_restarts_the_search():
    trial, width, time = 9, 4, 100
    # a commit that changes no search field after the pulse, with H_c = 255 so the
    # candidate is still held at the commit
    commit = 3 + 2 * 210
    case, _ = planted_case(trial, width, time, rms=7, records=240, seed=17, hold=255,
                           readout=False, extra=lambda p: p.at_spectrum(40, 0, 'arm', commit))
    result = chain.run_case(case)
    runs = result.search
    check([r.reason for r in runs] == [search.ADMITTED, search.ADMITTED], 'two admitted runs')
    first, second = runs
    check(first.end == second.restart, 'the commit ends the first run at E_r')
    check(second.restart - first.restart == (commit - 3) * 512, 'restart at spectrum A')
    check(len(first.pushes) == 1 and first.pushes[0][2] == 'run end'
          and first.pushes[0][0] == first.end + 2, 'held candidate pushed in E + 2')
    entry = first.pushes[0][1]
    check((entry.trial, 1 << entry.width, entry.spectrum) == (trial, width, 3 + 2 * time),
          'the pulse %s' % (entry,))
    # the STOP ends the second run in the cycle after the last frame_end beat reaches
    # the filterbank, 2M + m + 3 floor((m - 1) / 2) + 52 cycles after the last pin beat
    chain_run = result.plan.runs[0]
    last_beat = chain_run['start'] + chain_run['spectra'] * 512 - 1
    check(second.end == last_beat + 2 * 512 + 9 + 3 * 4 + 52 + 1, 'STOP run end')
    samples = second.samples[0]
    check(samples[0].count == 0 and samples[0].t == 0, 'counts begin again')
    warm = (1 << 6) + (1 << 4)
    check(all(not s.passed for trial_samples in second.samples for s in trial_samples
              if s.count < warm), 'warm-up again')


def main():
    selected = sys.argv[1:]
    failures = 0
    ran = 0
    for function in TESTS:
        if selected and function.__name__ not in selected:
            continue
        ran += 1
        try:
            function()
            print('PASS %s' % function.__name__)
        except Exception:
            failures += 1
            print('FAIL %s' % function.__name__)
            traceback.print_exc()
    print('%d of %d search tests passed' % (ran - failures, ran))
    print('FAIL' if failures else 'PASS')
    sys.exit(1 if failures else 0)


if __name__ == '__main__':
    main()
