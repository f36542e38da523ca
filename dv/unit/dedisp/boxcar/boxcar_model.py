"""Boxcar search and candidate selection of the transient search, written from
the unit note (Boxcar search, State words, Candidates), with the stimulus for
tb_dedisp_boxcar and the check of its log."""

import argparse
import pathlib
import random
import sys

LOG2_POINTS = 13
POINTS = 1 << LOG2_POINTS
REGION_FIRST = POINTS // 256        # R_0
REGION_END = POINTS // 16
CHANNELS = POINTS // 32             # V at C = 16
VALUE_WORDS = (CHANNELS + 24) // 25  # Q
STATE_BASE = REGION_FIRST + 2 * VALUE_WORDS
SPECTRUM_MOD = 1 << 48
COUNT_MAX = 65535
SCALE = [round(2 ** 15 * 2 ** (-k / 2)) for k in range(8)]
SERIES_MAX = (1 << 20) - 1

# Run end after the last record's close, during its walk, or after its walk
END_AT_CLOSE, END_IN_WALK, END_AFTER_WALK = 0, 1, 2


# LAYOUT
def ring_bins(span, widths):
    extra = max((1 << (widths - 1)) + 1, 8)
    return 8 * -(-(span + extra) // 8)


def layout(trials, widths):
    """Ring base and word count of each trial, packed after the state words."""
    base = STATE_BASE + 2 * len(trials)
    rings = []
    for delay, delay_min in trials:
        words = ring_bins(delay - delay_min, widths) // 8
        rings.append((base, words))
        base += words
    if base > REGION_END:
        raise ValueError('rings end at word %d, past the region end %d' % (base, REGION_END))
    return rings


# SERIES
def series(rng, length, level, spread):
    values = [min(SERIES_MAX, max(0, int(rng.gauss(level, spread)))) for _ in range(length)]
    return values


def add_pulse(values, start, width, height):
    for n in range(start, min(len(values), start + width)):
        values[n] = min(SERIES_MAX, values[n] + height)


# MODEL
def rho(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def log2_floor(value):
    return value.bit_length() - 1


class Trial:
    def __init__(self, delay, delay_min, base, words, values):
        self.delay = delay
        self.delay_min = delay_min
        self.base = base
        self.words = words
        self.values = values      # x by sample number n = t + m
        self.count = 0
        self.mu = 0
        self.sigma = 0
        self.running = [0] * 8

    def step(self, time, widths, shift, threshold):
        """Boxcar step of time sample t_in. Returns the result of a completed sample or None."""
        span = self.delay - self.delay_min
        if time < span:
            return None
        n = self.count
        x = self.values[n]
        sums = [sum(self.values[max(0, n - (1 << k) + 1):n + 1]) for k in range(widths)]
        scores = []
        for k in range(widths):
            excess = (sums[k] << 8) - (self.mu << k)
            scores.append(max(0, (excess * SCALE[k]) >> 15))
        best = max(range(widths), key=lambda k: (scores[k], -k))
        score = scores[best]
        passed = n >= (1 << shift) + (1 << (widths - 1)) and (score << 8) > threshold * self.sigma
        result = dict(trial=None, width=best, score=score, sigma=self.sigma, passed=passed,
                      delay=self.delay)

        big_x = x << 8
        if n == 0:
            mu, sigma = big_x, 0
        else:
            mu = self.mu + rho(big_x - self.mu, min(shift, log2_floor(n + 1)))
            sigma = self.sigma + rho(abs(big_x - self.mu) - self.sigma, min(shift, log2_floor(n)))
        self.mu, self.sigma = mu, sigma
        self.count = min(COUNT_MAX, n + 1)
        self.running = [0] + [sums[k] if k < widths else 0 for k in range(1, 8)]
        return result

    def word_a(self, time):
        ring = 8 * self.words
        fields = [(self.base, 13), (self.words, 10), ((time + 1) % ring, 13), (self.delay, 12),
                  (self.delay_min, 12), (self.count, 16), (self.mu, 28), (self.sigma, 28)]
        return pack(fields)

    def word_b(self):
        return pack([(self.running[k], 20 + k) for k in range(1, 8)])


def pack(fields):
    word, low = 0, 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word |= value << low
        low += width
    return word


def better(a, b):
    return a['score'] * b['sigma'] > b['score'] * a['sigma']


class Selection:
    def __init__(self, hold):
        self.hold = hold
        self.held = None
        self.merged = 0
        self.quiet = 0
        self.pushes = []
        self.events = {'replace': 0, 'worse': 0, 'quiet_push': 0, 'end_push': 0, 'tie': 0,
                       'sigma_zero': 0}

    def merge(self, best):
        if self.held is not None and best is not None and better(best, self.held):
            self.held = best
            self.merged = min(255, self.merged + 1)
            self.quiet = 0
            self.events['replace'] += 1
        elif self.held is not None:
            if best is not None:
                self.merged = min(255, self.merged + 1)
                self.events['worse'] += 1
            self.quiet += 1
        elif best is not None:
            self.held = best
            self.merged = 1
            self.quiet = 0
        if self.held is not None and self.quiet == self.hold:
            self.push()
            self.events['quiet_push'] += 1

    def run_end(self):
        if self.held is not None:
            self.push()
            self.events['end_push'] += 1

    def push(self):
        entry = dict(self.held)
        entry['merged'] = self.merged
        self.pushes.append(entry)
        self.held = None


def model_run(run):
    """Results per time sample, state words after each time sample and pushes of one run."""
    widths, shift, threshold = run['widths'], run['shift'], run['threshold']
    trials = [Trial(delay, delay_min, base, words, values)
              for (delay, delay_min), (base, words), values
              in zip(run['trials'], run['rings'], run['series'])]
    selection = Selection(run['hold'])
    results = {}
    words = {}
    for time in range(run['walked']):
        best = None
        results[time] = []
        for d, trial in enumerate(trials):
            result = trial.step(time, widths, shift, threshold)
            address = STATE_BASE + 2 * d
            words[(time, address)] = trial.word_a(time)
            if result is None:
                continue
            words[(time, address + 1)] = trial.word_b()
            result['trial'] = d
            spectrum = run['first_spectrum'] + time * run['time_sum']
            result['spectrum'] = (spectrum - run['time_sum']
                                  * (trial.delay + (1 << result['width']) - 1)) % SPECTRUM_MOD
            results[time].append(result)
            if result['passed']:
                if best is not None and not better(result, best) and not better(best, result):
                    selection.events['tie'] += 1
                if result['sigma'] == 0:
                    selection.events['sigma_zero'] += 1
                if best is None or better(result, best):
                    best = result
        # The close of the following record merges this time sample
        if time + 1 < run['records']:
            selection.merge(best)
    selection.run_end()
    return results, words, selection


# STIMULUS
def make_runs(seed):
    rng = random.Random(seed)
    runs = []

    # W = 8 with the largest spans that fit at LOG2_POINTS 13. Most rings are
    # exact (span + 2^(W-1) + 1 a multiple of 8), some trials have m > 0, and
    # the last trial takes every word left.
    spans = [0, 7, 7, 23, 31, 31, 47, 55, 63, 79, 87, 103, 111, 127, 135, 0]
    mins = [0, 5, 0, 11, 2, 40, 0, 0, 3, 0, 100, 0, 0, 7, 0, 0]
    rings_used = sum(ring_bins(s, 8) // 8 for s in spans[:-1])
    spare = REGION_END - STATE_BASE - 2 * 16 - rings_used
    spans[-1] = spare * 8 - 129
    runs.append(dict(widths=8, shift=3, threshold=6 * 256, hold=3, time_sum=2,
                     first_spectrum=3, groups=1, records=700, end=END_AT_CLOSE, end_groups=0,
                     trials=[(m + s, m) for s, m in zip(spans, mins)]))

    # W = 3 over three groups with small rings, H_c = 0
    trials = []
    for d in range(48):
        span = rng.randrange(0, 24)
        delay_min = rng.randrange(0, 30) if d % 4 == 1 else 0
        trials.append((delay_min + span, delay_min))
    runs.append(dict(widths=3, shift=2, threshold=5 * 256, hold=0, time_sum=7,
                     first_spectrum=SPECTRUM_MOD - 50, groups=3, records=160, end=END_IN_WALK,
                     end_groups=2, trials=trials))

    # W = 1 and a = 0, run end after the last walk
    trials = [(s, 0) for s in (rng.randrange(0, 40) for _ in range(32))]
    runs.append(dict(widths=1, shift=0, threshold=3 * 256, hold=1, time_sum=256,
                     first_spectrum=123456789, groups=2, records=120, end=END_AFTER_WALK,
                     end_groups=2, trials=trials))

    # W = 8 again after a W = 1 run, stale history in every ring
    runs.append(dict(runs[0], records=330, hold=2, first_spectrum=(1 << 47) + 5,
                     end=END_IN_WALK, end_groups=1))

    for number, run in enumerate(runs):
        run['rings'] = layout(run['trials'], run['widths'])
        run['walked'] = run['records'] if run['end'] != END_AT_CLOSE else run['records'] - 1
        run['series'] = make_series(rng, run, number)
    return runs


def make_series(rng, run, number):
    widths = run['widths']
    warm = (1 << run['shift']) + (1 << (widths - 1))
    all_series = []
    for delay, delay_min in run['trials']:
        length = max(0, run['records'] - (delay - delay_min)) + 4
        if len(all_series) in (1, 2):
            values = [40000 + 1000 * len(all_series)] * length  # sigma stays 0 until a pulse
        else:
            values = series(rng, length, 20000 + 700 * len(all_series), 300)
        all_series.append(values)

    for d, values in enumerate(all_series):
        length = len(values)
        # Warm-up edge: one sample short of the count, then at the count
        if d % 3 == 0 and warm + 2 < length:
            add_pulse(values, warm - 1, 1, 30000)
        if d % 3 == 1 and warm + 2 < length:
            add_pulse(values, warm, 1, 30000)
        # Pulses of every width, in runs of neighbouring time samples
        for _ in range(6):
            if length < warm + 40:
                break
            start = rng.randrange(warm, length - 4)
            width = 1 << rng.randrange(0, widths)
            height = rng.choice((800, 1500, 3000, 8000, 20000)) // max(1, width // 4)
            add_pulse(values, start, width, height)
            add_pulse(values, start + 1, width, height // 2)
        if d == 0 and number == 0:
            add_pulse(values, length - 30, 100, 2500)

    # Same span and series give equal ratios, so the lower trial must win
    if run['widths'] == 8:
        all_series[5] = list(all_series[4])
        all_series[2] = list(all_series[1])
    return all_series


def write_stimulus(runs, directory):
    """Program words for the testbench, one 32-bit word a line."""
    words = [len(runs)]
    values = []
    for run in runs:
        words += [run['widths'], run['shift'], run['threshold'], run['hold'], run['time_sum'] - 1,
                  run['first_spectrum'] & 0xFFFFFFFF, run['first_spectrum'] >> 32, run['groups'],
                  run['records'], run['end'], run['end_groups']]
        for (delay, delay_min), (base, ring_words), series_values in zip(
                run['trials'], run['rings'], run['series']):
            words += [base, ring_words, delay, delay_min, len(values), len(series_values)]
            values += series_values
    (directory / 'program.hex').write_text(''.join('%08x\n' % w for w in words))
    (directory / 'series.hex').write_text(''.join('%05x\n' % v for v in values))
    (directory / 'args.txt').write_text('+program_words=%d +series_values=%d\n'
                                        % (len(words), len(values)))


# CHECK
def check(runs, directory):
    log = (directory / 'log.txt').read_text().split('\n')
    errors = []
    got_results = {}
    got_pushes = {}
    got_writes = {}
    for line in log:
        field = line.split()
        if not field:
            continue
        if field[0] == 'R':
            run, time, trial, passed, width, score, sigma = (int(v) for v in field[1:8])
            got_results.setdefault((run, time), []).append(
                dict(trial=trial, passed=bool(passed), width=width, score=score, sigma=sigma))
        elif field[0] == 'Q':
            run = int(field[1])
            spectrum, trial, merged, score, sigma, width = (int(v) for v in field[2:8])
            got_pushes.setdefault(run, []).append(
                dict(spectrum=spectrum, trial=trial, merged=merged, score=score, sigma=sigma,
                     width=width))
        elif field[0] == 'W':
            run, time, address = (int(v) for v in field[1:4])
            got_writes.setdefault((run, time), []).append((address, int(field[4], 16)))
        elif field[0] == 'E':
            errors.append('testbench: ' + ' '.join(field[1:]))

    keys = ('trial', 'passed', 'width', 'score', 'sigma')
    totals = dict(results=0, passed=0, pushes=0, writes=0)
    for number, run in enumerate(runs):
        results, words, selection = model_run(run)
        abandoned = run['records'] - 1 if run['end'] == END_IN_WALK else None
        for time, expected in results.items():
            got = got_results.get((number, time), [])
            if time == abandoned:
                expected = expected[:len(got)]
            if len(got) != len(expected):
                errors.append('run %d t_in %d: %d results, expected %d'
                              % (number, time, len(got), len(expected)))
            for g, e in zip(got, expected):
                if any(g[k] != e[k] for k in keys):
                    errors.append('run %d t_in %d: result %s, expected %s'
                                  % (number, time, g, {k: e[k] for k in keys}))
            totals['results'] += len(got)
            totals['passed'] += sum(1 for e in expected if e['passed'])
            got_w = got_writes.get((number, time), [])
            expected_count = sum(1 for (t, _) in words if t == time)
            if time != abandoned and len(got_w) != expected_count:
                errors.append('run %d t_in %d: %d state writes, expected %d'
                              % (number, time, len(got_w), expected_count))
            for address, data in got_w:
                if words.get((time, address)) != data:
                    errors.append('run %d t_in %d: word %d written %050x, expected %s'
                                  % (number, time, address, data,
                                     '%050x' % words[(time, address)]
                                     if (time, address) in words else 'no write'))
            totals['writes'] += len(got_w)

        got = got_pushes.get(number, [])
        expected = selection.pushes
        if len(got) != len(expected):
            errors.append('run %d: %d pushes, expected %d' % (number, len(got), len(expected)))
        for index, (g, e) in enumerate(zip(got, expected)):
            for k in ('spectrum', 'trial', 'merged', 'score', 'sigma', 'width'):
                if g[k] != e[k]:
                    errors.append('run %d push %d: %s %d, expected %d' % (number, index, k, g[k], e[k]))
        totals['pushes'] += len(got)
        print('run %d: %d pushes, events %s' % (number, len(expected), selection.events))

    events = {}
    for run in runs:
        for key, value in model_run(run)[2].events.items():
            events[key] = events.get(key, 0) + value
    for key in ('replace', 'worse', 'quiet_push', 'end_push', 'tie', 'sigma_zero'):
        if events[key] == 0:
            errors.append('stimulus reaches no %s event' % key)

    print('boxcar: %(results)d results (%(passed)d passing), %(writes)d state writes, '
          '%(pushes)d pushes' % totals)
    for error in errors[:30]:
        print('ERROR', error)
    if errors:
        print('FAIL dedisp_boxcar: %d errors' % len(errors))
        return 1
    print('PASS dedisp_boxcar')
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('command', choices=('generate', 'check'))
    parser.add_argument('directory', type=pathlib.Path)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()
    runs = make_runs(args.seed)
    args.directory.mkdir(parents=True, exist_ok=True)
    if args.command == 'generate':
        write_stimulus(runs, args.directory)
        return 0
    return check(runs, args.directory)


if __name__ == '__main__':
    sys.exit(main())
