from typing import NamedTuple

import numpy as np

from .control import Unsure
from .dispersion import Series

QUEUE_DEPTH = 64
GROUP_LANES = 16
GROUPS_MAX = 16
WIDTHS_MAX = 8
DELAY_MAX = 4095
COUNT_MAX = 65535
MERGED_MAX = 255
BIN_BITS = 25
BINS_PER_WORD = 8
VALUES_PER_WORD = 25
SPECTRUM_MASK = (1 << 48) - 1
# fixed port cycles per group and per time sample in the rate formula
GROUP_FIXED = 32
SAMPLE_FIXED = 64
# the walk of a record begins 14 cycles after its close
WALK_MARGIN = 14
# slack of the verdict bound E_r + V + N_DM + 32
VERDICT_SLACK = 32
# r_k = round(2^15 . 2^(-k/2))
RATIOS = (32768, 23170, 16384, 11585, 8192, 5793, 4096, 2896)

REASONS = ('ADMITTED', 'FILTERBANK', 'CHANNELS', 'CURVE', 'DIODE', 'DELAY', 'FIT', 'RATE')
ADMITTED, FILTERBANK, CHANNELS, CURVE, DIODE, DELAY, FIT, RATE = range(8)

STATUS_SEARCHING = 1 << 0
STATUS_REFUSED = 1 << 1
STATUS_REASON_SHIFT = 4
IRQ_SEARCH_REFUSED = 1 << 10
IRQ_CANDIDATE = 1 << 11


# SETTINGS
def settings(cfg):
    """Effective search fields of a committed configuration, clamped as the unit
    loads them."""
    groups = cfg['search_groups'] & 0x1F
    widths = cfg['search_widths'] & 0xF
    return {
        'enable': bool(cfg['search_enable'] & 1),
        'groups': 1 if groups == 0 else min(groups, GROUPS_MAX),
        'widths': 1 if widths == 0 else min(widths, WIDTHS_MAX),
        'shift': cfg['search_shift'] & 0xF,
        'hold': cfg['search_hold'] & 0xFF,
        'k0': cfg['search_k0'] & 0xFFFFFF,
        'dk': cfg['search_dk'] & 0xFFFF,
        'threshold': cfg['search_threshold'] & 0xFFFF,
    }


def diode_switches(cfg):
    return bool(cfg['diode_enable'] & 1) and cfg['diode_period'] > 0 \
        and 0 < cfg['diode_on'] < cfg['diode_period']


def scales(search):
    trials = GROUP_LANES * search['groups']
    return search['k0'] + search['dk'] * np.arange(trials, dtype=np.int64)


def delay_table(curve, trial_scales):
    """delta(o, d) = floor((k_d.u(o) + 2^15) / 2^16), trials by channels."""
    k = np.asarray(trial_scales, dtype=np.int64)
    u = np.asarray(curve, dtype=np.int64)
    return (k[:, None] * u[None, :] + (1 << 15)) >> 16


# LAYOUT AND ADMISSION
class Layout:
    """Region words, rings and port cycles of an admitted configuration."""

    def __init__(self, points, channels, time_sum, search, largest, smallest):
        trials = GROUP_LANES * search['groups']
        widths = search['widths']
        self.channels = channels
        self.trials = trials
        self.largest = np.asarray(largest, dtype=np.int64)
        self.smallest = np.asarray(smallest, dtype=np.int64)
        span = self.largest - self.smallest
        self.value_words = -(-channels // VALUES_PER_WORD)
        self.extra = max((1 << (widths - 1)) + 1, BINS_PER_WORD)
        self.ring_bins = BINS_PER_WORD * (-(-(span + self.extra) // BINS_PER_WORD))
        self.rmw = span // BINS_PER_WORD + 2
        self.first_word = points // 256
        self.region = 15 * points // 256
        ring_words = self.ring_bins // BINS_PER_WORD
        self.words = int(2 * self.value_words + 2 * trials + ring_words.sum())
        rings = self.first_word + 2 * self.value_words + 2 * trials
        self.ring_base = rings + np.concatenate([[0], np.cumsum(ring_words)[:-1]]).astype(np.int64)
        groups = search['groups']
        self.cost = int(groups * (channels + GROUP_FIXED) + (2 * self.rmw + widths + 5).sum()
                        + (groups + 1) * self.value_words + SAMPLE_FIXED)
        self.budget = 15 * (time_sum * points // 8 - WALK_MARGIN)

    @property
    def fits(self):
        return self.words <= self.region

    @property
    def rate_ok(self):
        return 16 * (self.cost + 2) <= self.budget

    @property
    def walk_bound(self):
        """16(X + 2)/15 rounded up, the walk length that the rate check allows for,
        as the note's tables give it."""
        return -(-16 * (self.cost + 2) // 15)


def curve_entries(curve, channels):
    """u(0) to u(V-1) from the curve RAM; an entry that the host never wrote stops
    the model, because its value is undefined after power-up."""
    values = []
    for o in range(channels):
        value = curve.get(o) if isinstance(curve, dict) else curve[o]
        if value is None:
            raise ValueError('delay curve entry %d is used by the admission and was never '
                             'written' % o)
        values.append(int(value) & 0xFFFF)
    return np.array(values, dtype=np.int64)


def monotonic(u):
    steps = np.diff(u)
    if u[-1] >= u[0]:
        return bool(np.all(steps >= 0))
    return bool(np.all(steps <= 0))


def admit(points, filterbank, cfg, curve, curve_count):
    """Admission of a restart: (reason code, layout or None, curve entries or None).
    filterbank gives the loaded enable, c and S."""
    if not filterbank['enable'] or filterbank['c'] < 4:
        return FILTERBANK, None, None
    channels = (points // 2) >> filterbank['c']
    if channels != curve_count:
        return CHANNELS, None, None
    u = curve_entries(curve, channels)
    if not monotonic(u):
        return CURVE, None, u
    if diode_switches(cfg):
        return DIODE, None, u
    search = settings(cfg)
    ends = delay_table(u[[0, -1]], scales(search))
    largest, smallest = ends.max(axis=1), ends.min(axis=1)
    if largest.max() > DELAY_MAX:
        return DELAY, None, u
    layout = Layout(points, channels, filterbank['S'], search, largest, smallest)
    if not layout.fits:
        return FIT, layout, u
    if not layout.rate_ok:
        return RATE, layout, u
    return ADMITTED, layout, u


# DEDISPERSED SERIES
def series(values, table, last_walk):
    """x_d[t] of every trial for the output times completed by the walks of records
    0 to last_walk, t from -m_d to last_walk - D_d. Channels of one delay are summed
    first, as the walk sums a run, and each run sum then enters every output time
    at its own lag."""
    values = np.asarray(values, dtype=np.int64)
    out = []
    for lag in np.asarray(table, dtype=np.int64):
        largest, smallest = int(lag.max()), int(lag.min())
        length = last_walk - largest + smallest + 1
        total = np.zeros(max(length, 0), dtype=np.int64)
        if length > 0:
            for delay in np.unique(lag):
                run = values[:, lag == delay].sum(axis=1)
                begin = int(delay) - smallest
                total += run[begin:begin + length]
        out.append(Series(-smallest, total))
    return out


class WalkError(ValueError):
    pass


def accumulate(values, curve, trial_scales, widths, ring_bins=None):
    """The walks of every record over the trials' rings of 25-bit bins, 8 to a word,
    as the unit forms the series: channels in walk order, runs of one delay summed,
    the run of the smallest delay written and the others added, adds below t_0
    skipped, one read-modify-write per word. Returns per trial the completed
    samples as (t_in, t, x, history), history giving x_d[t - 2^k] as the boxcar
    reads it back from the ring for the k with n >= 2^k. ring_bins replaces the
    ring size B_d of every trial, to show what a smaller ring breaks."""
    values = np.asarray(values, dtype=np.int64)
    records, channels = values.shape
    u = np.asarray(curve, dtype=np.int64)
    order = range(channels) if u[-1] >= u[0] else range(channels - 1, -1, -1)
    extra = max((1 << (widths - 1)) + 1, BINS_PER_WORD)
    out = []
    for d, lag in enumerate(delay_table(u, trial_scales)):
        largest, smallest = int(lag.max()), int(lag.min())
        size = BINS_PER_WORD * (-(-(largest - smallest + extra) // BINS_PER_WORD))
        if ring_bins is not None:
            size = ring_bins
        ring = [None] * size
        pointer = 0
        completed = []
        for t_in in range(records):
            runs = []
            for o in order:
                delay = int(lag[o])
                if t_in < delay - smallest:
                    continue
                if runs and runs[-1][0] == delay:
                    runs[-1][1] += int(values[t_in, o])
                else:
                    runs.append([delay, int(values[t_in, o])])

            # one read-modify-write per word as the walk leaves it
            left = set()
            current = None
            for delay, total in runs:
                index = pointer - (delay - smallest)
                if index < 0:
                    index += size
                word = index // BINS_PER_WORD
                if word != current:
                    # a ring that is no whole number of words wraps inside a word
                    if word in left and size % BINS_PER_WORD == 0:
                        raise WalkError('trial %d visits word %d twice in time sample %d'
                                        % (d, word, t_in))
                    if current is not None:
                        left.add(current)
                    current = word
                if delay == smallest:
                    ring[index] = total
                elif ring[index] is None:
                    raise WalkError('trial %d adds into bin %d before it is opened' % (d, index))
                else:
                    ring[index] += total
                if ring[index] >= 1 << BIN_BITS:
                    raise WalkError('trial %d bin %d overflows' % (d, index))

            if t_in >= largest - smallest:
                t = t_in - largest
                index = (pointer - (largest - smallest)) % size
                history = {}
                for k in range(1, widths):
                    if t + smallest >= 1 << k:
                        history[k] = ring[(index - (1 << k)) % size]
                completed.append((t_in, t, ring[index], history))
            pointer += 1
            if pointer == size:
                pointer = 0
        out.append(completed)
    return out


# BOXCAR SEARCH
def rho(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


class Sample(NamedTuple):
    t: int
    count: int          # n, samples completed before this one
    x: int
    sums: tuple         # B_0 to B_{W-1}
    scores: tuple       # s_0 to s_{W-1}
    width: int          # k*
    score: int          # s
    mu: int             # baseline before the update
    sigma: int          # spread before the update
    passed: bool


class Trial:
    """Running sums, baseline and spread of one trial, updated per completed sample."""

    def __init__(self, widths, shift, threshold):
        self.widths = widths
        self.shift = shift
        self.threshold = threshold
        self.count = 0
        self.mu = 0
        self.sigma = 0
        self.running = [0] * widths

    def step(self, t, x, history):
        """history(k) gives x_d[t - 2^k]; it is asked only where n >= 2^k."""
        n = self.count
        sums = [x]
        for k in range(1, self.widths):
            old = history(k) if n >= 1 << k else 0
            self.running[k] = (0 if n == 0 else self.running[k]) + x - old
            sums.append(self.running[k])

        mu, sigma = self.mu, self.sigma
        scores = []
        for k, total in enumerate(sums):
            excess = (total << 8) - (mu << k)
            scores.append(max(0, (excess * RATIOS[k]) >> 15))
        score = max(scores)
        width = scores.index(score)
        warm = n >= (1 << self.shift) + (1 << (self.widths - 1))
        passed = warm and (score << 8) > self.threshold * sigma

        # the shift grows with n up to a
        level = x << 8
        if n == 0:
            self.mu, self.sigma = level, 0
        else:
            self.mu = mu + rho(level - mu, min(self.shift, (n + 1).bit_length() - 1))
            self.sigma = sigma + rho(abs(level - mu) - sigma, min(self.shift, n.bit_length() - 1))
        self.count = min(n + 1, COUNT_MAX)
        return Sample(t, n, x, tuple(sums), tuple(scores), width, score, mu, sigma, passed)


def search_trial(samples, widths, shift, threshold):
    """Boxcar steps over one trial's completed samples x_d[t_0], x_d[t_0 + 1], ...
    given as a Series."""
    trial = Trial(widths, shift, threshold)
    x = [int(v) for v in samples.values]
    out = []
    for j, value in enumerate(x):
        out.append(trial.step(samples.first + j, value, lambda k, j=j: x[j - (1 << k)]))
    return out


# CANDIDATES
class Candidate(NamedTuple):
    trial: int
    width: int
    score: int
    sigma: int
    spectrum: int


def better(a, b):
    """a has the larger s/sigma, by cross multiplication."""
    return a.score * b.sigma > b.score * a.sigma


def select(passing):
    """Best of the passing candidates of one time sample, taken in increasing trial
    order, so ties go to the lower trial."""
    best = None
    for candidate in sorted(passing, key=lambda item: item.trial):
        if best is None or better(candidate, best):
            best = candidate
    return best


class Entry(NamedTuple):
    spectrum: int
    trial: int
    merged: int
    score: int
    sigma: int
    width: int

    def words(self):
        return (self.spectrum & 0xFFFFFFFF,
                ((self.spectrum >> 32) & 0xFFFF) | (self.trial << 16) | (self.merged << 24),
                self.score & 0xFFFFFFFF,
                (self.sigma & 0xFFFFFFF) | (self.width << 28))

    @classmethod
    def from_words(cls, words):
        w0, w1, w2, w3 = words
        return cls((w0 | ((w1 & 0xFFFF) << 32)), (w1 >> 16) & 0xFF, w1 >> 24, w2,
                   w3 & 0xFFFFFFF, (w3 >> 28) & 0x7)


class Holder:
    """The held candidate H with its merged count m and quiet count q."""

    def __init__(self, hold):
        self.hold = hold
        self.held = None
        self.merged = 0
        self.quiet = 0

    def entry(self):
        h = self.held
        return Entry(h.spectrum, h.trial, self.merged, h.score, h.sigma, h.width)

    def merge(self, candidate):
        """Merges the candidate of one time sample (None when no trial passed) and
        returns the entry pushed in the next cycle, or None."""
        if self.held is not None and candidate is not None and better(candidate, self.held):
            self.held = candidate
            self.merged = min(self.merged + 1, MERGED_MAX)
            self.quiet = 0
        elif self.held is not None:
            if candidate is not None:
                self.merged = min(self.merged + 1, MERGED_MAX)
            self.quiet += 1
        elif candidate is not None:
            self.held = candidate
            self.merged = 1
            self.quiet = 0
        if self.held is not None and self.quiet == self.hold:
            entry = self.entry()
            self.held = None
            return entry
        return None

    def take(self):
        """The held entry at a run end, or None."""
        if self.held is None:
            return None
        entry = self.entry()
        self.held = None
        return entry


# ONE RUN OF THE SEARCH
class Run:
    """One run of the search, from a filterbank restart to its run end.

    filterbank: loaded enable, c, S and bits; cfg: committed configuration with the
    search and diode fields; curve: entries by output channel (dict or array);
    restart: cycle E_r of the restart frame_start at the filterbank input; end: run
    end E, or None when the run outlasts the case or a reset cuts it; reset: cycle
    of a reset that cuts the run; values: (records, V) filterbank values of the
    closed records; closes: close cycle c_t of each record."""

    def __init__(self, points, filterbank, cfg, curve, curve_count, restart, end, first_spectrum,
                 values, closes, reset=None):
        self.points = points
        self.filterbank = filterbank
        self.cfg = cfg
        self.curve = curve
        self.curve_count = curve_count
        self.restart = restart
        self.end = end
        self.first_spectrum = first_spectrum
        self.values = np.asarray(values, dtype=np.int64)
        self.closes = list(closes)
        self.reset = reset


class Result:
    pass


def verdict_bound(points, filterbank, search, restart):
    channels = (points // 2) >> filterbank['c']
    return restart + channels + GROUP_LANES * search['groups'] + VERDICT_SLACK


def process(run):
    """Admission, series, boxcar search, selection and merges of one run. The result
    carries the pushes with their cycles, the refusal reason and the cycles that
    bound the verdict."""
    result = Result()
    result.run = run
    search = settings(run.cfg)
    result.settings = search
    result.restart = run.restart
    result.end = run.end
    result.reset = run.reset
    result.verdict_bound = verdict_bound(run.points, run.filterbank, search, run.restart)
    # a run end before the verdict bound may abandon the admission
    result.abandoned = run.end is not None and run.end + 1 <= result.verdict_bound
    result.pushes = []
    result.candidates = {}
    result.samples = []
    result.series = []
    result.layout = None
    result.table = None
    result.reason = None
    if not search['enable']:
        return result
    result.reason, result.layout, curve = admit(run.points, run.filterbank, run.cfg, run.curve,
                                                run.curve_count)
    if result.reason != ADMITTED:
        return result

    records = len(run.values)
    if run.end is not None and records and run.closes[-1] >= run.end:
        raise ValueError('record closes in cycle %d, at or after the run end %d'
                         % (run.closes[-1], run.end))
    table = delay_table(curve, scales(search))
    result.table = table
    # the last record's walk is merged at the close of a following record, which
    # never comes in the run
    last_walk = records - 2
    result.series = series(run.values, table, last_walk) if last_walk >= 0 else \
        [Series(-int(lag.min()), np.zeros(0, dtype=np.int64)) for lag in table]
    time_sum = run.filterbank['S']
    passing = {}
    for d, samples in enumerate(result.series):
        steps = search_trial(samples, search['widths'], search['shift'], search['threshold'])
        result.samples.append(steps)
        largest = int(table[d].max())
        for step in steps:
            if not step.passed:
                continue
            t_in = step.t + largest
            spectrum = (run.first_spectrum + time_sum * (t_in - largest - (1 << step.width) + 1)) \
                & SPECTRUM_MASK
            passing.setdefault(t_in, []).append(
                Candidate(d, step.width, step.score, step.sigma, spectrum))

    holder = Holder(search['hold'])
    for t_in in range(last_walk + 1):
        candidate = select(passing.get(t_in, []))
        result.candidates[t_in] = candidate
        merge_cycle = run.closes[t_in + 1] + 1
        entry = holder.merge(candidate)
        if entry is not None:
            result.pushes.append((merge_cycle + 1, entry, 'hold'))
    if run.end is not None:
        entry = holder.take()
        if entry is not None:
            result.pushes.append((run.end + 2, entry, 'run end'))
    if run.reset is not None:
        result.pushes = [push for push in result.pushes if push[0] < run.reset]
    return result


# REGISTERS OVER A CASE
def status_in(results, resets, access):
    """SEARCH_STATUS in an access cycle, from the runs of a case in restart order.
    The restart mark in E_r + 1 clears the fields from E_r + 2, and the verdict
    sets them from the cycle after it."""
    last_reset = max([cycle for cycle in resets if cycle <= access], default=None)
    runs = [r for r in results if r.restart + 2 <= access
            and (last_reset is None or r.restart > last_reset)]
    if not runs:
        return 0
    run = runs[-1]
    if run.reason is None:
        return 0
    if access <= run.verdict_bound:
        raise Unsure('SEARCH_STATUS read in cycle %d lies between the restart mark in cycle %d '
                     'and the verdict bound %d' % (access, run.restart + 1, run.verdict_bound))
    if run.abandoned:
        raise Unsure('SEARCH_STATUS read in cycle %d: the run end in cycle %d may have abandoned '
                     'the admission of the restart in cycle %d' % (access, run.end, run.restart))
    if run.reason != ADMITTED:
        return STATUS_REFUSED | (run.reason << STATUS_REASON_SHIFT)
    if run.end is None or access <= run.end + 1:
        return STATUS_SEARCHING
    return 0


def irq_in(events, clears, resets, access, bit, name):
    """One IRQ_STATUS bit from event windows (low, high, certain); an event and a
    clear in one cycle leave the bit set."""
    last_reset = max([cycle for cycle in resets if cycle < access], default=-1)
    last_clear = max([cycle for cycle, data in clears
                      if data & bit and last_reset < cycle < access], default=-1)
    value = 0
    for low, high, certain in events:
        if low <= last_reset or low >= access or high < last_clear:
            continue
        if certain and high < access and low >= last_clear:
            value = bit
        else:
            raise Unsure('IRQ_STATUS read in cycle %d meets the %s event in cycles %d to %d'
                         % (access, name, low, high))
    return value


class Queue:
    """The candidate queue and its counters over a case, driven by pushes at their
    cycles and by the pops of CANDIDATE_DATA3 reads."""

    def __init__(self, results, resets):
        pushes = [(cycle, entry) for r in results for cycle, entry, _ in r.pushes]
        self.events = sorted([(cycle, 1, entry) for cycle, entry in pushes]
                             + [(cycle, 0, None) for cycle in resets], key=lambda e: e[:2])
        self.next = 0
        self.entries = []
        self.accepted = []    # push cycles
        self.dropped = []     # drop cycles
        self.popped = []      # (access cycle, entry)

    def advance(self, cycle):
        """Applies every push and reset of the cycles before cycle."""
        while self.next < len(self.events) and self.events[self.next][0] < cycle:
            when, kind, entry = self.events[self.next]
            self.next += 1
            if kind == 0:
                self.entries = []
            elif len(self.entries) < QUEUE_DEPTH:
                self.entries.append(entry)
                self.accepted.append(when)
            else:
                self.dropped.append(when)

    def head_word(self, word):
        return self.entries[0].words()[word] if self.entries else 0

    def pop(self, access):
        if self.entries:
            self.popped.append((access, self.entries.pop(0)))


class Registers:
    """Expected values of the search registers over a case."""

    def __init__(self, results, resets, irq_clears, stats_clears=()):
        self.results = sorted(results, key=lambda r: r.restart)
        self.resets = sorted(resets)
        self.irq_clears = list(irq_clears)
        self.stats_clears = sorted(stats_clears)
        self.queue = Queue(self.results, self.resets)
        self.levels = {}

    def refused_events(self):
        out = []
        for r in self.results:
            if r.reason is None or r.reason == ADMITTED:
                continue
            if r.abandoned:
                # no verdict comes in the run_end mark cycle or later
                out.append((r.restart + 1, min(r.verdict_bound, r.end), False))
            else:
                out.append((r.restart + 1, r.verdict_bound, True))
        return out

    def read(self, access, name):
        """Value of a read with this access cycle. Reads must come in access order,
        because a read of CANDIDATE_DATA3 pops."""
        queue = self.queue
        queue.advance(access)
        if name == 'SEARCH_STATUS':
            return status_in(self.results, self.resets, access)
        if name == 'CANDIDATE_LEVEL':
            return len(queue.entries)
        if name.startswith('CANDIDATE_DATA'):
            word = int(name[-1])
            value = queue.head_word(word)
            if word == 3:
                queue.pop(access)
            return value
        if name == 'STAT_CANDIDATES_DROPPED':
            return self.dropped_before(access)
        raise ValueError(name)

    def dropped_before(self, access):
        """Drops counted by a read in this access cycle: events of earlier cycles
        since the last reset or STATS_CLEAR, which keeps the events of its own cycle."""
        after = max([cycle for cycle in self.resets if cycle < access], default=-1)
        clear = max([cycle for cycle in self.stats_clears if cycle < access], default=None)
        return sum(1 for cycle in self.queue.dropped
                   if cycle > after and (clear is None or cycle >= clear) and cycle < access)

    def irq(self, access):
        """IRQ_STATUS bits SEARCH_REFUSED and CANDIDATE in an access cycle."""
        self.queue.advance(access)
        candidate = [(cycle, cycle, True) for cycle in self.queue.accepted]
        return (irq_in(self.refused_events(), self.irq_clears, self.resets, access,
                       IRQ_SEARCH_REFUSED, 'search refusal')
                | irq_in(candidate, self.irq_clears, self.resets, access, IRQ_CANDIDATE,
                         'candidate'))

    def finish(self, cycles):
        """Drop count read at the end of the case."""
        self.queue.advance(cycles + 65)
        near = [cycle for cycle in self.queue.dropped if cycles - 4 <= cycle <= cycles + 64]
        if near:
            raise ValueError('candidate drop in cycle %d meets the counter reads' % near[0])
        return self.dropped_before(cycles)
