#!/usr/bin/env python3
"""Cases, reference-model expectations and checks of the search run-control unit test."""
import argparse
import json
import pathlib
import random
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[2] / 'model'))

from kfs_model import config, search  # noqa: E402

END_STOP, END_BROKEN, END_COMMIT, END_RESET = range(4)
MODE_FIXED, MODE_READ_COMMIT, MODE_READ_BROKEN, MODE_READ_RESET = range(4)
STALL_NONE, STALL_DEADLINE = range(2)
WALK_START = 14
BROKEN_GAP = 25  # next frame after a broken one
SPECTRUM_MASK = (1 << 48) - 1


# CONFIGURATIONS
def ramp(channels, top=65535, bottom=0):
    return np.round(np.linspace(bottom, top, channels)).astype(np.int64)


class Case:
    """Runs of one simulation. Each run is a dict of the bench's run line and
    the model's inputs."""

    def __init__(self, name, log2_points, seed):
        self.name = name
        self.log2_points = log2_points
        self.points = 1 << log2_points
        self.frame = self.points // 8
        self.entries = self.points // 32
        self.random = random.Random(seed)
        self.numpy = np.random.default_rng(seed)
        self.runs = []
        self.curves = []
        self.values = []
        self.values_used = 0

    def curve(self, entries):
        entries = np.asarray(entries, dtype=np.int64)
        full = np.zeros(self.entries, dtype=np.int64)
        full[:len(entries)] = entries
        # entries past the loaded ones keep the curve monotonic for any V
        if len(entries) < self.entries:
            full[len(entries):] = entries[-1]
        self.curves.append(full)
        return len(self.curves) - 1

    def noise(self, records, channels, low=90, high=110):
        return self.numpy.integers(low, high + 1, size=(records, channels), dtype=np.int64)

    def pulse(self, values, run, at, trial, height=70):
        """A pulse dispersed as trial sees it, starting at output time at."""
        channels = values.shape[1]
        curve = self.curves[run['curve_set']][:channels]
        cfg = run['cfg']
        scale = cfg['search_k0'] + trial * cfg['search_dk']
        lags = search.delay_table(curve, [scale])[0]
        for o in range(channels):
            t = at + int(lags[o]) - int(lags.min())
            if 0 <= t < values.shape[0]:
                values[t, o] = min(255, values[t, o] + height)
        return values

    def add(self, curve_set, c=6, time_sum=2, fb_enable=1, bits=0, gap=40, end_kind=END_STOP,
            end_mode=MODE_FIXED, end_offset=None, records=None, reset_length=3, values=None,
            first_spectrum=None, curve_count=None, access_percent=6, stall_mode=STALL_NONE,
            stall_param=0, refused_write=0, pop_percent=30, pulses=(), **fields):
        channels = (self.points // 2) >> c
        span = time_sum * self.frame
        if records is None:
            records = (end_offset // span + 2) if end_offset is not None else 8
        fields.setdefault('search_enable', 1)
        cfg = config.make(**fields)
        run = {
            'gap': gap, 'end_kind': end_kind, 'end_mode': end_mode,
            'end_offset': end_offset if end_offset is not None else records * span,
            'reset_length': reset_length,
            'fb': {'enable': fb_enable, 'c': c, 'S': time_sum, 'bits': bits},
            'cfg': cfg, 'curve_set': curve_set,
            'curve_count': channels if curve_count is None else curve_count,
            'first_spectrum': (self.random.getrandbits(48) if first_spectrum is None
                               else first_spectrum) & SPECTRUM_MASK,
            'records': records, 'access_percent': access_percent, 'stall_mode': stall_mode,
            'stall_param': stall_param, 'refused_write': refused_write,
            'pop_percent': pop_percent,
        }
        if values is None:
            values = self.noise(records, channels)
        for at, trial in pulses:
            self.pulse(values, run, at, trial)
        run['values_base'] = self.values_used if fb_enable else -1
        if fb_enable:
            self.values.append(values)
            self.values_used += values.size
        run['values'] = values
        self.runs.append(run)
        return run

    # FILES
    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        # a commit is a run end followed at once by the next restart
        for index, run in enumerate(self.runs):
            following = self.runs[index + 1] if index + 1 < len(self.runs) else None
            if run['end_kind'] == END_COMMIT and (following is None or following['gap'] != 0):
                run['end_kind'] = END_STOP
            if following is not None and following['gap'] == 0 and run['end_kind'] != END_COMMIT:
                raise ValueError('run %d restarts at once after a run that is no commit'
                                 % (index + 1))
        lines = []
        trials = []
        for index, run in enumerate(self.runs):
            fb, cfg = run['fb'], run['cfg']
            lines.append(' '.join(str(int(v)) for v in (
                run['gap'], run['end_kind'], run['end_mode'], run['end_offset'],
                run['reset_length'], fb['enable'], fb['c'], fb['S'], fb['bits'],
                cfg['search_enable'], cfg['search_groups'], cfg['search_widths'],
                cfg['search_shift'], cfg['search_hold'], cfg['search_k0'], cfg['search_dk'],
                cfg['search_threshold'], cfg['diode_enable'], cfg['diode_period'],
                cfg['diode_on'], run['curve_count'], run['curve_set'], run['first_spectrum'],
                run['values_base'], run['records'], run['access_percent'], run['stall_mode'],
                run['stall_param'], run['refused_write'], run['pop_percent'])))
            reason, layout, _ = self.admission(run)
            if search.settings(cfg)['enable'] and reason == search.ADMITTED:
                for d in range(layout.trials):
                    trials.append('%d %d %d %d %d %d' % (
                        index, d, layout.ring_base[d], layout.ring_bins[d] // 8,
                        layout.largest[d], layout.smallest[d]))
        (out / 'runs.txt').write_text('\n'.join(lines) + '\n')
        (out / 'trials.txt').write_text('\n'.join(trials) + '\n' if trials else '')
        flat = np.concatenate([v.reshape(-1) for v in self.values]) if self.values else \
            np.zeros(1, dtype=np.int64)
        (out / 'values.hex').write_text('\n'.join('%02x' % v for v in flat) + '\n')
        (out / 'curves.hex').write_text(
            '\n'.join('%04x' % v for curve in self.curves for v in curve) + '\n')
        np.save(out / 'values.npy', flat)
        plan = {'name': self.name, 'log2_points': self.log2_points,
                'curves': [c.tolist() for c in self.curves],
                'runs': [{k: v for k, v in run.items() if k != 'values'} for run in self.runs]}
        (out / 'plan.json').write_text(json.dumps(plan))

    def admission(self, run):
        return search.admit(self.points, run['fb'], run['cfg'], self.curves[run['curve_set']],
                            run['curve_count'])


# CASES
# Size 11 with S = 2: 512 cycles per record. R16 searches V = 16 channels
# (C = 64) with delays 4d, R64 V = 64 (C = 16); both are admitted with walks
# of about 150 and 250 cycles against the 498 that the rate check allows.
# R64G2 has two groups at S = 3, with every delay 0.
SPAN = 512
R16 = dict(c=6, search_groups=1, search_widths=1, search_shift=1, search_hold=255,
           search_k0=0, search_dk=4, search_threshold=0x0300)
R64 = dict(R16, c=4, search_widths=2)
R64G2 = dict(R64, time_sum=3, search_groups=2, search_dk=0)


def mixed_curve():
    """Increasing over entries 0 to 15, falling over 16 to 31: V = 16 passes the
    curve check and V = 32 or 64 fails it."""
    return np.concatenate([ramp(16), ramp(16, top=100, bottom=65535)])


def walk_cut(t, k):
    """Run end offset k cycles into the walk of record t (from c_t + 14)."""
    return (t + 1) * SPAN - 1 + WALK_START + k


def final_run(case, curve_set, **extra):
    fields = dict(R16)
    fields.update(extra)
    return case.add(curve_set, end_offset=12 * SPAN, records=13, gap=40,
                    pulses=[(4, 0), (7, 1)], **fields)


def admission(case, by_reset):
    mixed = case.curve(mixed_curve())
    # every cycle from E_r + 1 to well past the verdict bound E_r + V + N_DM + 32
    # and the word A bound E_r + V + 2N_DM + 64
    plans = [
        dict(R16),                                                  # admitted
        dict(R16, c=5),                                             # CURVE
        dict(R16, time_sum=1),                                      # RATE
        dict(R16, search_dk=300),                                   # DELAY
        dict(R16, curve_count=15),                                  # CHANNELS
        dict(R16, c=3),                                             # FILTERBANK
        dict(R16, search_enable=0),                                 # search off
        dict(R16, diode_enable=1, diode_period=64, diode_on=32),    # DIODE
        dict(R16, search_widths=5),                                 # FIT
    ]
    for fields in plans:
        channels = (case.points // 2) >> fields['c']
        for k in range(1, channels + 2 * 16 + 100):
            if by_reset:
                case.add(mixed, end_kind=END_RESET, end_offset=k, records=1,
                         reset_length=case.random.randint(1, 4), gap=case.random.randint(4, 20),
                         **fields)
            else:
                case.add(mixed, end_kind=END_BROKEN, end_offset=k, records=1,
                         gap=BROKEN_GAP + case.random.randint(0, 6), **fields)
    final_run(case, mixed)


def case_admission_end(case):
    admission(case, False)


def case_admission_reset(case):
    admission(case, True)


def walks(case, by_reset, step):
    kind = END_RESET if by_reset else END_BROKEN
    gap = 8 if by_reset else BROKEN_GAP
    for curve, fields, longest, pulse in ((ramp(16), R16, 190, 3), (ramp(64), R64, 275, 4)):
        curve_set = case.curve(curve)
        for k in range(-2, longest, step):
            case.add(curve_set, end_kind=kind, end_offset=walk_cut(5, k), records=7,
                     gap=gap + case.random.randint(0, 5),
                     pulses=[(pulse + case.random.randint(0, 1), 0)], **fields)
        final_run(case, curve_set, **fields)


def case_walk_end(case):
    walks(case, False, 1)


def case_walk_reset(case):
    walks(case, True, 1)


def case_read_in_flight(case):
    """Run ends at the first cycle with a granted read still to return: commits at a
    frame boundary, broken frames and resets. Two groups at S = 3 walk for longer
    than a spectrum, so frame boundaries fall inside the walks."""
    set64 = case.curve(ramp(64))
    set16 = case.curve(ramp(16))
    for index in range(16):
        case.add(set64, end_kind=END_COMMIT, end_mode=MODE_READ_COMMIT, end_offset=6 * 3 * SPAN // 2,
                 records=14, gap=0 if index else 40, pulses=[(4, 0)], **R64G2)
    for mode, kind in ((MODE_READ_BROKEN, END_BROKEN), (MODE_READ_RESET, END_RESET)):
        for fields in (R64G2, R64, R16):
            for _ in range(6):
                offset = case.random.randint(6 * SPAN, 8 * SPAN)
                case.add(set64 if fields['c'] == 4 else set16, end_kind=kind,
                         end_mode=mode, end_offset=offset, records=14, gap=BROKEN_GAP + 5,
                         pulses=[(4, 0)], **fields)
    final_run(case, set64, **R64)


def case_walk_commit_12(case):
    """Commits at frame boundaries inside walks. At LOG2_POINTS 12 with S = 3,
    C = 16 (V = 128) and four groups with every delay 0, each walk takes more
    than 512 channel steps, so the boundary after the next record's first
    spectrum falls inside it."""
    set128 = case.curve(ramp(128))
    fields = dict(c=4, time_sum=3, search_groups=4, search_widths=1, search_shift=1,
                  search_hold=255, search_k0=0, search_dk=0, search_threshold=0x0300)
    span = 3 * case.frame
    for index in range(24):
        t = 4 + index % 3
        case.add(set128, end_kind=END_COMMIT, end_offset=t * span + case.frame,
                 records=t + 2, gap=40 if index == 0 else 0, pulses=[(3, 0)],
                 access_percent=case.random.choice((0, 3, 6)), **fields)
    case.add(set128, end_offset=8 * span, records=9, gap=0, pulses=[(3, 0)], **fields)


def case_broken_walk(case):
    """Broken frames in the last spectrum of record t + 1 during walk t, after the
    record's first beats have left, so the filterbank aborts the record. The walk
    is held at its last state writes to reach that spectrum."""
    set16 = case.curve(ramp(16))
    set64 = case.curve(ramp(64))
    for fields, curve_set, into in ((R16, set16, 150), (R64, set64, 40)):
        for t in (4, 5):
            for kind in (END_BROKEN, END_RESET):
                case.add(curve_set, end_kind=kind, end_offset=(t + 1) * SPAN - 1 + SPAN // 2 + into,
                         records=t + 3, gap=BROKEN_GAP + 3, pulses=[(4, 0)], access_percent=6,
                         stall_mode=STALL_DEADLINE, stall_param=40, **fields)
    final_run(case, set64, **R64)


def old_beats(case, log2_points):
    if log2_points == 11:
        curve_set = case.curve(ramp(16))
        fields = dict(R16)
        span = SPAN
        pulse = 3
    else:
        # V = 8: a record is one word, so the closed record's record_start
        # beat comes in E + 11, after the restart mark
        curve_set = case.curve(ramp(8))
        fields = dict(R16, time_sum=3, search_dk=0, search_widths=2)
        span = 3 * case.frame
        pulse = 4
    # commits right after a record close, back to back
    for index in range(8):
        records = case.random.randint(6, 9)
        case.add(curve_set, end_kind=END_COMMIT, end_offset=records * span, records=records + 1,
                 gap=0 if index else 40, pulses=[(pulse, 0)], **fields)
    # STOP after a close and a restart 1 to 12 cycles later
    for gap in range(1, 13):
        records = case.random.randint(6, 8)
        case.add(curve_set, end_kind=END_STOP, end_offset=records * span, records=records + 1,
                 gap=gap, pulses=[(pulse, 0)], **fields)
    # a commit after a close, and a reset among the old run's last beats
    for delay in range(1, 14):
        records = case.random.randint(6, 8)
        case.add(curve_set, end_kind=END_COMMIT, end_offset=records * span, records=records + 1,
                 gap=30, pulses=[(pulse, 0)], **fields)
        case.add(curve_set, end_kind=END_RESET, end_offset=delay, records=2, gap=0,
                 pulses=[], **fields)
    case.add(curve_set, end_offset=10 * span, records=11, gap=40, pulses=[(pulse, 0)], **fields)


def case_old_beats(case):
    old_beats(case, 11)


def case_old_beats_10(case):
    old_beats(case, 10)


def close_schedules(case, curve_set):
    """Pulse time and H_c for each push kind at a run end E right after a
    close: a step-4 push in E + 1, H left for E + 2, and H_c = 0. The model
    picks them from flat values with one pulse."""
    found = {}
    records = 10
    channels = 16
    closes = [(t + 1) * SPAN - 1 for t in range(records)]
    end = records * SPAN
    for hold in (0, 1, 2, 3, 4, 5):
        for at in range(3, records - 1):
            values = np.full((records, channels), 100, dtype=np.int64)
            run = {'curve_set': curve_set, 'cfg': config.make(**dict(
                {k: v for k, v in R16.items() if k != 'c'}, search_enable=1, search_hold=hold))}
            case.pulse(values, run, at, 0)
            result = search.process(search.Run(
                case.points, {'enable': True, 'c': 6, 'S': 2, 'bits': 0}, run['cfg'],
                case.curves[curve_set], channels, 0, end, 0, values, closes))
            cycles = [cycle - end for cycle, _, _ in result.pushes]
            if hold == 0 and cycles and 'hold0' not in found:
                found['hold0'] = (at, hold)
            if hold and 1 in cycles and 2 not in cycles and 'step4' not in found:
                found['step4'] = (at, hold)
            if hold and 2 in cycles and 1 not in cycles and 'held' not in found:
                found['held'] = (at, hold)
    if len(found) != 3:
        raise ValueError('no pulse gives every push kind at the run end: %s' % found)
    return found, records


def case_close_in_end(case):
    curve_set = case.curve(ramp(16))
    found, records = close_schedules(case, curve_set)
    for name, (at, hold) in sorted(found.items()):
        fields = dict(R16, search_hold=hold)
        flat = lambda: np.full((records + 1, 16), 100, dtype=np.int64)  # noqa: E731
        # STOP, then a commit followed by a run of its own
        case.add(curve_set, end_kind=END_STOP, end_offset=records * SPAN, records=records + 1,
                 values=flat(), pulses=[(at, 0)], **fields)
        case.add(curve_set, end_kind=END_COMMIT, end_offset=records * SPAN, records=records + 1,
                 values=flat(), pulses=[(at, 0)], gap=40, **fields)
        case.add(curve_set, end_offset=8 * SPAN, records=9, gap=0, pulses=[(4, 0)], **R16)
        # a reset in E, E + 1 and E + 2
        for delay in range(3):
            case.add(curve_set, end_kind=END_RESET, end_offset=records * SPAN + delay,
                     records=records + 1, values=flat(), pulses=[(at, 0)], gap=40, **fields)
    final_run(case, curve_set)


def case_long_run(case):
    """More than 65,536 time samples, so t_in holds at 65,535, then a reset in a
    walk and a run that starts counting again."""
    curve_set = case.curve(ramp(16))
    fields = dict(R16, search_widths=3, search_shift=2, search_hold=3)
    records = 65600
    values = case.noise(records, 16)
    run = case.add(curve_set, end_kind=END_RESET, end_offset=walk_cut(records - 3, 90),
                   records=records, values=values, pop_percent=20, refused_write=1, **fields)
    for at in list(range(100, records - 100, 4999)) + [65520, 65533, 65540, 65552, 65570]:
        case.pulse(values, run, at, case.random.randint(0, 15))
    case.add(curve_set, end_offset=12 * SPAN, records=13, gap=30, pulses=[(6, 2), (9, 0)],
             **fields)


def case_deadline(case):
    """Walks held at their last state writes so that they end 40 cycles before
    the close mark of the following record, and in the last cycle allowed."""
    set16 = case.curve(ramp(16))
    case.add(set16, stall_mode=STALL_DEADLINE, stall_param=40, end_offset=12 * SPAN,
             records=13, pulses=[(4, 0)], **R16)
    case.add(set16, stall_mode=STALL_DEADLINE, stall_param=0, access_percent=0,
             end_offset=12 * SPAN, records=13, pulses=[(4, 0)], **R16)
    case.add(set16, stall_mode=STALL_DEADLINE, stall_param=0, access_percent=0,
             end_kind=END_RESET, end_offset=walk_cut(8, 300), records=10, pulses=[(4, 0)], **R16)
    set64 = case.curve(ramp(64))
    case.add(set64, stall_mode=STALL_DEADLINE, stall_param=0, access_percent=0,
             end_offset=12 * SPAN, records=13, pulses=[(4, 0)], **R64)
    final_run(case, set64, **R64)


AIM_WORD_END = 'word_end'          # verdict on the beat that completes word 0
AIM_LATER_BEATS = 'later_beats'    # verdict among the later beats of record 0


def case_refusal_store(case):
    """Refused runs whose verdicts fall among the beats of record 0. At
    LOG2_POINTS 12 with C = 16 and S = 1 the beat with channel 24, which
    completes value-store word 0, comes in E_r + 139, inside the verdict bound
    E_r + V + N_DM + 32. Each reason is played at N_DM of 16 to 112, and N_DM
    of 128 to 256 moves the verdict over the later beats of the record."""
    monotonic = case.curve(ramp(case.entries))
    bent = case.curve(np.concatenate([ramp(case.entries // 2),
                                      ramp(case.entries // 2, top=100, bottom=65535)]))
    base = dict(R16, c=4, time_sum=1)
    channels = (case.points // 2) >> base['c']
    refusals = (
        (search.CHANNELS, monotonic, [dict(curve_count=channels - 1)]),
        (search.CURVE, bent, [{}]),
        (search.DIODE, monotonic, [dict(diode_enable=1, diode_period=64, diode_on=32)]),
        (search.DELAY, monotonic, [dict(search_dk=300)]),
        (search.FIT, monotonic, [dict(search_widths=8, search_dk=1)]),
        (search.RATE, monotonic, [dict(search_dk=4), dict(search_dk=0)]),
    )

    def reason_of(curve_set, fields):
        fields = dict(fields)
        curve_count = fields.pop('curve_count', channels)
        fb = {'enable': 1, 'c': fields.pop('c'), 'S': fields.pop('time_sum'), 'bits': 0}
        return search.admit(case.points, fb, config.make(search_enable=1, **fields),
                            case.curves[curve_set], curve_count)[0]

    # beat with channel 24 in record 0, pair 3 of V/8
    word_end = case.frame - 1 + 12 - (2 << base['c']) * (channels // 8 - 4)
    for groups in range(1, 8):
        for reason, curve_set, choices in refusals:
            # RATE needs a light load, so it is missing at the larger N_DM
            for choice in choices:
                fields = dict(base, search_groups=groups, **choice)
                if reason_of(curve_set, fields) != reason:
                    continue
                # a STOP after record 2, and a broken frame one to four cycles after the beat
                run = case.add(curve_set, end_offset=3 * case.frame, records=4, **fields)
                run['verdict_aim'] = AIM_WORD_END
                run = case.add(curve_set, end_kind=END_BROKEN,
                               end_offset=word_end + 1 + case.random.randint(0, 3), records=1,
                               gap=BROKEN_GAP + case.random.randint(0, 6), **fields)
                run['verdict_aim'] = AIM_WORD_END
                break
    for groups in range(8, 17):
        fields = dict(base, search_groups=groups, curve_count=channels + 1)
        if reason_of(monotonic, fields) != search.CHANNELS:
            raise ValueError('sweep run with %d groups is not refused' % groups)
        run = case.add(monotonic, end_offset=3 * case.frame, records=4, **fields)
        run['verdict_aim'] = AIM_LATER_BEATS
    final_run(case, monotonic)


CASES = {
    'admission_end': (11, case_admission_end),
    'admission_reset': (11, case_admission_reset),
    'walk_end': (11, case_walk_end),
    'walk_reset': (11, case_walk_reset),
    'read_in_flight': (11, case_read_in_flight),
    'broken_walk': (11, case_broken_walk),
    'old_beats': (11, case_old_beats),
    'close_in_end': (11, case_close_in_end),
    'deadline': (11, case_deadline),
    'long_run': (11, case_long_run),
    'old_beats_10': (10, case_old_beats_10),
    'walk_commit_12': (12, case_walk_commit_12),
    'refusal_store': (12, case_refusal_store),
}


# CHECK
class Dump:
    def __init__(self, path):
        self.starts, self.ends, self.status, self.levels = {}, {}, [], []
        self.events, self.pops, self.resets_released, self.errors, self.stalls = [], [], [], [], []
        self.walks = []
        self.marks, self.fallbacks, self.aborts, self.old_beats = [], [], [], []
        self.verdict_cycle_requests = []
        self.finished = None
        for line in path.read_text().splitlines():
            part = line.split()
            if not part:
                continue
            kind = part[0]
            if kind == 'B':
                self.starts[int(part[1])] = int(part[2])
            elif kind == 'E':
                self.ends[int(part[1])] = (int(part[2]), int(part[3]))
            elif kind == 'S':
                self.status.append((int(part[1]), (int(part[2]), int(part[3]))))
            elif kind == 'L':
                self.levels.append((int(part[1]), int(part[2])))
            elif kind == 'V':
                self.events.append((int(part[1]), part[2]))
            elif kind == 'P':
                self.pops.append((int(part[1]), int(part[2]), int(part[3], 16)))
            elif kind == 'Y':
                self.resets_released.append(int(part[1]))
            elif kind == 'U':
                self.verdict_cycle_requests.append(int(part[1]))
            elif kind == 'O':
                self.old_beats.append(tuple(int(p) for p in part[1:]))
            elif kind == 'A':
                self.aborts.append(int(part[1]))
            elif kind == 'M':
                self.marks.append(tuple(int(p) for p in part[1:]))
            elif kind == 'F':
                self.fallbacks.append((int(part[1]), int(part[2])))
            elif kind == 'W':
                self.walks.append(tuple(int(p) for p in part[1:]))
            elif kind == 'K':
                self.stalls.append(tuple(int(p) for p in part[1:]))
            elif kind == 'ERROR':
                self.errors.append(line)
            elif kind == 'Z':
                self.finished = int(part[1])
            else:
                raise ValueError('dump line not understood: %s' % line)


def entry_of(value):
    return search.Entry.from_words([(value >> (32 * i)) & 0xFFFFFFFF for i in range(4)])


class Checker:
    def __init__(self, plan, values, dump):
        self.plan = plan
        self.points = 1 << plan['log2_points']
        self.frame = self.points // 8
        self.dump = dump
        self.failures = []
        self.notes = []
        self.values = values
        self.results = []
        self.resets = []
        # outputs are unknown until the first reset has acted
        self.start = dump.resets_released[0] if dump.resets_released else 0

    def fail(self, text):
        if len(self.failures) < 60:
            self.failures.append(text)

    # Model runs on the schedule the bench played
    def model(self):
        for index, run in enumerate(self.plan['runs']):
            if index not in self.dump.starts:
                self.fail('run %d never started' % index)
                continue
            restart = self.dump.starts[index]
            end, reset = self.dump.ends.get(index, (-1, -1))
            end = None if end < 0 else end
            reset = None if reset < 0 else reset
            if reset is not None:
                self.resets.append(reset)
            else:
                # a reset in the next run still cuts this run's last push
                later = [cut for _, cut in self.dump.ends.values() if cut > restart]
                reset = min(later) if later else None
            fb = run['fb']
            channels = (self.points // 2) >> fb['c']
            span = fb['S'] * self.frame
            stop = end if end is not None else reset
            closed = 0
            while closed < run['records'] and restart + (closed + 1) * span - 1 < stop:
                closed += 1
            if fb['enable']:
                base = run['values_base']
                values = self.values[base:base + run['records'] * channels].reshape(
                    run['records'], channels)[:closed]
            else:
                values = np.zeros((closed, channels), dtype=np.int64)
            closes = [restart + (t + 1) * span - 1 for t in range(closed)]
            loaded = {'enable': bool(fb['enable']), 'c': fb['c'], 'S': fb['S'],
                      'bits': fb['bits']}
            result = search.process(search.Run(
                self.points, loaded, run['cfg'], np.asarray(self.plan['curves'][run['curve_set']]),
                run['curve_count'], restart, end, run['first_spectrum'], values, closes, reset))
            result.index = index
            result.channels = channels
            self.results.append(result)

    def pushes(self):
        expected = sorted((cycle, entry) for r in self.results for cycle, entry, _ in r.pushes)
        seen = sorted(cycle for cycle, kind in self.dump.events
                      if kind in ('C', 'D') and cycle > self.start)
        want = [cycle for cycle, _ in expected]
        if seen != want:
            missing = sorted(set(want) - set(seen))
            extra = sorted(set(seen) - set(want))
            self.fail('push cycles differ from the model: missing %s, unexpected %s'
                      % (missing[:8], extra[:8]))
        # queue replay with the bench's pops
        queue = search.Queue(self.results, self.resets)
        accepted = []
        for cycle, level, head in self.dump.pops:
            queue.advance(cycle)
            if level != len(queue.entries):
                self.fail('pop in cycle %d: level %d, model %d' % (cycle, level, len(queue.entries)))
            want_head = queue.entries[0] if queue.entries else None
            got = entry_of(head)
            if want_head is None:
                if head != 0:
                    self.fail('pop of the empty queue in cycle %d reads %032x' % (cycle, head))
            elif got != want_head:
                self.fail('pop in cycle %d: %s, model %s' % (cycle, got, want_head))
            queue.pop(cycle)
        queue.advance(1 << 62)
        drops = sorted(cycle for cycle, kind in self.dump.events if kind == 'D' and cycle > self.start)
        if drops != sorted(queue.dropped):
            self.fail('drops in cycles %s, model %s' % (drops[:8], queue.dropped[:8]))
        return len(expected), len(self.dump.pops)

    def levels(self):
        """CANDIDATE_LEVEL from cycle p + 1 after a push and a + 1 after a pop."""
        changes = {}
        pushes = [(c, 'push') for r in self.results for c, _, _ in r.pushes]
        drops = set(c for c, kind in self.dump.events if kind == 'D' and c > self.start)
        events = sorted([(c, 1, kind) for c, kind in pushes]
                        + [(c, 0, 'pop') for c, _, _ in self.dump.pops]
                        + [(c, 2, 'reset') for c in self.resets])
        level = 0
        for cycle, _, kind in events:
            if kind == 'reset':
                level = 0
                changes[cycle] = level
            elif kind == 'pop':
                if level:
                    level -= 1
                    changes[cycle + 1] = level
            elif cycle not in drops:
                level = min(level + 1, 64)
                changes[cycle + 1] = level
        expected = []
        last = 0
        for cycle in sorted(changes):
            if changes[cycle] != last:
                expected.append((cycle, changes[cycle]))
                last = changes[cycle]
        seen = [(c, v) for c, v in self.dump.levels if c > self.start]
        if seen != expected:
            for a, b in zip(seen + [None] * len(expected), expected + [None] * len(seen)):
                if a != b:
                    self.fail('CANDIDATE_LEVEL changes %s, expected %s' % (a, b))
                    break

    def status(self):
        """SEARCH_STATUS against Admission, Status, with the verdict cycle read
        from the first change after the restart mark."""
        observed = [(c, v) for c, v in self.dump.status if c > self.start]
        points = [(0, (0, 0))]
        refused_windows = []
        verdicts = {}
        for r in sorted(self.results, key=lambda item: item.restart):
            mark = r.restart + 1
            reset = r.reset
            limit_end = r.end + 1 if r.end is not None else None
            points.append((mark + 1, (0, 0)))
            if r.reason is not None:
                limit = r.verdict_bound + 1
                if limit_end is not None:
                    limit = min(limit, limit_end)
                if reset is not None:
                    limit = min(limit, reset - 1)
                changes = [c for c, _ in observed if mark + 1 < c <= limit]
                if changes:
                    seen = changes[0]
                    verdicts[r.index] = seen - 1
                    if r.reason == search.ADMITTED:
                        points.append((seen, (1, 0)))
                        if r.end is not None:
                            points.append((r.end + 2, (0, 0)))
                    else:
                        points.append((seen, (0, r.reason)))
                        # The note gives no cycle for the event. It must belong to
                        # the verdict: in v or in v + 1 with the status.
                        refused_windows.append((seen - 1, seen))
                else:
                    lasted = (r.end if r.end is not None else reset if reset is not None
                              else 1 << 62)
                    if lasted >= r.verdict_bound:
                        self.fail('run %d: no verdict by its bound E_r + V + N_DM + 32 = %d'
                                  % (r.index, r.verdict_bound))
            if reset is not None:
                points.append((reset, (0, 0)))
        expected = []
        last = (0, 0)
        timeline = {}
        for cycle, value in sorted(points, key=lambda p: p[0]):
            timeline[cycle] = value
        for cycle in sorted(timeline):
            if timeline[cycle] != last:
                expected.append((cycle, timeline[cycle]))
                last = timeline[cycle]
        if observed != expected:
            for a, b in zip(observed + [None] * len(expected), expected + [None] * len(observed)):
                if a != b:
                    self.fail('SEARCH_STATUS change %s, expected %s' % (a, b))
                    break
        # refusal events: one per refused run with a verdict, inside its window
        events = sorted(c for c, kind in self.dump.events if kind == 'X' and c > self.start)
        self.refusal_at_mark = sum(1 for r in self.results if r.end is not None
                                   and r.end + 1 in events)
        for low, high in refused_windows:
            inside = [c for c in events if low <= c <= high]
            if len(inside) != 1:
                self.fail('refusal events %s in cycles %d to %d, expected one' % (inside, low, high))
        matched = set(c for low, high in refused_windows for c in events if low <= c <= high)
        for c in events:
            if c not in matched:
                self.fail('refusal event in cycle %d outside a refused run\'s window' % c)
        return verdicts

    def schedule(self):
        """The bench kept every fixed run end and gap of the plan."""
        previous = None
        for index, run in enumerate(self.plan['runs']):
            if index not in self.dump.starts or index not in self.dump.ends:
                self.fail('run %d was not played' % index)
                continue
            restart = self.dump.starts[index]
            end, reset = self.dump.ends[index]
            if run['end_mode'] == MODE_FIXED:
                cut = reset if run['end_kind'] == END_RESET else end
                if cut - restart != run['end_offset']:
                    self.fail('run %d ended %d cycles after its restart, planned %d'
                              % (index, cut - restart, run['end_offset']))
            if previous is not None and restart - previous < run['gap']:
                self.fail('run %d restarted %d cycles after the last run end, planned at least %d'
                          % (index, restart - previous, run['gap']))
            previous = end if end >= 0 else reset + run['reset_length']  # release of this run's reset

    def run(self):
        if self.dump.finished is None:
            self.fail('the bench did not finish')
        for line in self.dump.errors:
            self.fail('bench: ' + line)
        self.model()
        pushes, pops = self.pushes()
        self.levels()
        verdicts = self.status()
        self.verdicts = verdicts
        return pushes, pops, verdicts


# POINTS EACH CASE MUST REACH
# Mark lines: run, cycle, walk active, read in flight, searching, reason,
# admission writes, end kind, all in the cycle E (or of the reset).
def marks_of(checker, kind=None):
    out = []
    for run, cycle, active, flight, searching, reason, written, end_kind in checker.dump.marks:
        if kind is None or end_kind == kind:
            out.append(dict(run=run, cycle=cycle, active=active, flight=flight,
                            searching=searching, reason=reason, written=written, kind=end_kind))
    return out


def reasons(checker):
    return {r.index: r.reason for r in checker.results}


def need(checker, count, least, text):
    if count < least:
        checker.fail('point not reached: %s (%d of at least %d)' % (text, count, least))


def require_admission(checker, kind):
    reason = reasons(checker)
    marks = marks_of(checker, kind)
    admitted = [m for m in marks if reason.get(m['run']) == search.ADMITTED]
    refused = [m for m in marks if reason.get(m['run']) not in (None, search.ADMITTED)]
    need(checker, sum(1 for m in admitted if not m['searching']), 20,
         'admitted run ends before its verdict')
    need(checker, sum(1 for m in admitted if m['searching'] and m['written'] < 16), 5,
         'admitted run ends after its verdict with word A writes pending')
    need(checker, sum(1 for m in admitted if m['searching'] and m['written'] == 16), 5,
         'admitted run ends after its word A writes')
    need(checker, sum(1 for m in refused if m['reason'] == 0), 20, 'refused run ends before its verdict')
    need(checker, sum(1 for m in refused if m['reason'] != 0), 20, 'refused run ends after its verdict')


def require_walks(checker, kind):
    marks = marks_of(checker, kind)
    need(checker, sum(1 for m in marks if m['active']), 300, 'run ends inside a walk')
    need(checker, sum(1 for m in marks if m['active'] and m['flight']), 20,
         'run ends inside a walk with a read in flight')


def require_read_in_flight(checker):
    for kind, text in ((END_COMMIT, 'commit'), (END_BROKEN, 'broken frame'), (END_RESET, 'reset')):
        need(checker, sum(1 for m in marks_of(checker, kind) if m['flight'] and m['active']), 10,
             '%s with a read in flight' % text)


def require_walk_commit(checker):
    need(checker, sum(1 for m in marks_of(checker, END_COMMIT) if m['active']), 16,
         'commit inside a walk')


def require_broken_walk(checker):
    need(checker, len(checker.dump.aborts), 4, 'record aborts after a broken frame in a walk')
    need(checker, sum(1 for m in marks_of(checker, END_BROKEN) if m['active']), 4,
         'broken frame inside a walk')
    need(checker, sum(1 for m in marks_of(checker, END_RESET) if m['active']), 4,
         'reset inside a held walk')


def require_old_beats(checker, record_start):
    need(checker, len(checker.dump.old_beats), 20, 'old beats after a restart mark')
    if record_start:
        need(checker, sum(1 for beat in checker.dump.old_beats if beat[2] == 0), 5,
             'old record_start beats after a restart mark')


def require_close_in_end(checker):
    kinds = {'step4': 0, 'held': 0}
    for r in checker.results:
        if r.end is None:
            continue
        cycles = [cycle for cycle, _, _ in r.pushes]
        kinds['step4'] += (r.end + 1) in cycles
        kinds['held'] += (r.end + 2) in cycles
    need(checker, kinds['step4'], 2, 'step-4 push in E + 1 after a close in E')
    need(checker, kinds['held'], 2, 'push of H in E + 2 after a close in E')


def require_deadline(checker):
    plan = checker.plan['runs']
    near = sum(1 for run, _, distance, _ in checker.dump.stalls
               if plan[run]['stall_param'] and -64 <= distance < 0)
    last = sum(1 for run, _, distance, _ in checker.dump.stalls
               if plan[run]['stall_param'] == 0 and distance == 0)
    need(checker, near, 3, 'walk ending within 64 cycles of its deadline')
    need(checker, last, 10, 'walk ending in the last cycle allowed')
    need(checker, sum(1 for m in marks_of(checker, END_RESET) if m['active']), 1,
         'reset inside a held walk')


def require_long_run(checker):
    latest = max((t for _, t, _, _ in checker.dump.walks), default=0)
    need(checker, latest, 65540, 'walk of a time sample past 65,535')
    long = checker.results[0]
    late = [cycle for cycle, _, _ in long.pushes if cycle > long.restart + 65537 * 2 * checker.frame]
    need(checker, len(late), 2, 'pushes of time samples past 65,536')


def value_beats(checker, index, records=None):
    """Cycles of the value beats of run index as the bench schedules them, each
    with whether it carries the last channel of a value-store word (channel
    25m + 24 or V - 1). With records given, only the beats of the first ones."""
    run = checker.plan['runs'][index]
    c, span = run['fb']['c'], run['fb']['S'] * checker.frame
    channels = (checker.points // 2) >> c
    step, pairs = 2 << c, channels // 8
    restart = checker.dump.starts[index]
    end, reset = checker.dump.ends[index]
    cut = end if end >= 0 else reset
    beats = {}
    for t in range(run['records'] if records is None else records):
        close = restart + (t + 1) * span - 1
        for pair in range(pairs):
            if close - checker.frame + step * (pair + 1) >= cut:
                continue
            for half in (0, 1):
                first = 8 * pair + 4 * half
                beats[close + 12 + half - step * (pairs - 1 - pair)] = any(
                    o % 25 == 24 or o == channels - 1 for o in range(first, first + 4))
    return beats


def require_refusal_store(checker):
    reason = reasons(checker)
    reached = {AIM_WORD_END: 0, AIM_LATER_BEATS: 0}
    for index, run in enumerate(checker.plan['runs']):
        aim = run.get('verdict_aim')
        if aim is None:
            continue
        verdict = checker.verdicts.get(index)
        if reason.get(index) in (None, search.ADMITTED) or verdict is None:
            checker.fail('run %d is not refused with a verdict' % index)
            continue
        offset = verdict - checker.dump.starts[index]

        # verdict against the aimed beats
        if aim == AIM_WORD_END:
            if value_beats(checker, index).get(verdict):
                reached[aim] += 1
            else:
                checker.fail("refused run %d has its verdict in E_r + %d, off a value-store "
                             "word's last beat" % (index, offset))
            continue
        beats = value_beats(checker, index, records=1)
        word_ends = [cycle for cycle, last in beats.items() if last]
        if word_ends and min(word_ends) < verdict < max(beats) and not beats.get(verdict):
            reached[aim] += 1
        else:
            checker.fail("refused run %d has its verdict in E_r + %d, outside the later beats "
                         "of record 0 or on a word's last beat" % (index, offset))

    need(checker, reached[AIM_WORD_END], 78,
         "refused run with a value-store word's last beat in its verdict cycle")
    need(checker, reached[AIM_LATER_BEATS], 9,
         "refused run with its verdict among the later beats of record 0, off a word's last beat")
    checker.notes.append('%d refused runs with a word\'s last beat in the verdict cycle, %d with the '
                         'verdict among the later beats of record 0 elsewhere'
                         % (reached[AIM_WORD_END], reached[AIM_LATER_BEATS]))


REQUIREMENTS = {
    'admission_end': lambda c: require_admission(c, END_BROKEN),
    'admission_reset': lambda c: require_admission(c, END_RESET),
    'walk_end': lambda c: require_walks(c, END_BROKEN),
    'walk_reset': lambda c: require_walks(c, END_RESET),
    'read_in_flight': require_read_in_flight,
    'broken_walk': require_broken_walk,
    'old_beats': lambda c: require_old_beats(c, False),
    'old_beats_10': lambda c: require_old_beats(c, True),
    'close_in_end': require_close_in_end,
    'deadline': require_deadline,
    'long_run': require_long_run,
    'walk_commit_12': require_walk_commit,
    'refusal_store': require_refusal_store,
}


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='command', required=True)
    sub.add_parser('list')
    generate = sub.add_parser('generate')
    generate.add_argument('--case', required=True)
    generate.add_argument('--seed', type=int, required=True)
    generate.add_argument('--out', required=True)
    check = sub.add_parser('check')
    check.add_argument('--case', required=True)
    check.add_argument('--out', required=True)
    args = parser.parse_args()

    if args.command == 'list':
        for name, (log2_points, _) in CASES.items():
            print(name, log2_points)
        return 0
    out = pathlib.Path(args.out)
    if args.command == 'generate':
        log2_points, build = CASES[args.case]
        case = Case(args.case, log2_points, args.seed)
        build(case)
        case.write(out)
        return 0
    plan = json.loads((out / 'plan.json').read_text())
    values = np.load(out / 'values.npy')
    checker = Checker(plan, values, Dump(out / 'dump.txt'))
    pushes, pops, verdicts = checker.run()
    checker.schedule()
    REQUIREMENTS[args.case](checker)
    runs = len(plan['runs'])
    if checker.failures:
        for text in checker.failures:
            print('FAIL %s: %s' % (args.case, text))
        return 1
    if checker.dump.walks:
        longest = max(w[2] for w in checker.dump.walks)
        closest = max(w[3] for w in checker.dump.walks)
        print('%s: %d walks, longest %d cycles, closest end %d cycles from its deadline'
              % (args.case, len(checker.dump.walks), longest, closest))
    if checker.dump.verdict_cycle_requests:
        print('%s: %d requests other than value-store writes in the cycle of an admitting verdict'
              % (args.case, len(checker.dump.verdict_cycle_requests)))
    if getattr(checker, 'refusal_at_mark', 0):
        print('%s: %d refusal events in the cycle of the run_end mark, from verdicts in E'
              % (args.case, checker.refusal_at_mark))
    for text in checker.notes:
        print('%s: %s' % (args.case, text))
    print('PASS %s: %d runs, %d pushes, %d pops, %d verdicts' % (args.case, runs, pushes, pops,
                                                                  len(verdicts)))
    return 0


if __name__ == '__main__':
    sys.exit(main())
