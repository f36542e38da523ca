#!/usr/bin/env python3

import os
import sys

import numpy as np

LOG2_POINTS = 10
POINTS = 1 << LOG2_POINTS
FRAME_BEATS = POINTS // 8
CHANNELS = POINTS // 2
BLOCKS = 16
BLOCK_CHANNELS = CHANNELS // BLOCKS
S2_MAX = (1 << 28) - 1
MASK32 = 0xFFFFFFFF
RECORD_BYTES = 128 + 9 * POINTS
HEADER_FIELDS = ['first_spectrum', 'pps_count', 'sample_offset', 'config_count', 'diode_on',
                 'zero_filled', 'diode_transition', 'fft_overflow', 'saturation', 'restart',
                 'spectra', 'overflow_spectra', 'saturation_count', 'flagged_blocks',
                 'blanked_blocks', 'reserved_14', 'other fields']


# STIMULUS

def mix(value):
    x = np.asarray(value, dtype=np.uint64) & MASK32
    x ^= x >> np.uint64(16)
    x = (x * np.uint64(0x7FEB352D)) & MASK32
    x ^= x >> np.uint64(15)
    x = (x * np.uint64(0x846CA68B)) & MASK32
    x ^= x >> np.uint64(16)
    return x


def gauss(r):
    r = r.astype(np.int64)
    return (r & 255) + ((r >> 8) & 255) + ((r >> 16) & 255) + (r >> 24) - 510


def stokes(seed, spectra, channels, levels, modes):
    """Stokes values for spectra (rows) and channels (columns)."""
    spectra = np.asarray(spectra, dtype=np.uint64)[:, None] & MASK32
    channels_u = np.asarray(channels, dtype=np.uint64)[None, :]
    key = mix(np.uint64(seed) ^ mix(spectra ^ mix(channels_u)))
    xr = gauss(mix(key ^ np.uint64(1)))
    xi = gauss(mix(key ^ np.uint64(2)))
    yr = gauss(mix(key ^ np.uint64(3)))
    yi = gauss(mix(key ^ np.uint64(4)))
    r5 = mix(key ^ np.uint64(5)).astype(np.int64)
    channel_class = (np.asarray(channels)[None, :] % 8) + np.zeros_like(xr)
    steady = channel_class == 0
    xr = np.where(steady, 200, xr)
    xi = np.where(steady, 0, xi)
    yr = np.where(steady, 150, yr)
    yi = np.where(steady, 50, yi)
    burst = (channel_class == 1) & ((r5 & 15) == 0)
    scale = np.where(burst, 4, 1)
    xr, xi, yr, yi = xr * scale, xi * scale, yr * scale, yi * scale
    level = np.asarray(levels, dtype=np.int64)[:, None]
    xx = np.minimum((xr * xr + xi * xi) >> level, 65535)
    yy = np.minimum((yr * yr + yi * yi) >> level, 65535)
    re = np.clip((xr * yr + xi * yi) >> level, -32768, 32767)
    im = np.clip((xi * yr - xr * yi) >> level, -32768, 32767)
    mode = np.asarray(modes, dtype=np.int64)[:, None] + np.zeros_like(im)
    im = np.where(mode == 1, 1, im)
    return xx, yy, re, im


# THRESHOLDS

def thresholds(m, rate):
    """Thresholds, cached on disk because the draw takes seconds at M = 256."""
    cache = os.environ.get('SK_THRESHOLD_CACHE')
    known = {}
    if cache and os.path.exists(cache):
        for line in open(cache):
            key_m, key_rate, t_lo, t_hi = line.split()
            known[(int(key_m), key_rate)] = (int(t_lo), int(t_hi))
    key = (m, repr(rate))
    if key not in known:
        known[key] = draw_thresholds(m, rate)
        if cache:
            with open(cache, 'a') as out:
                out.write('%d %s %d %d\n' % (m, repr(rate), *known[key]))
    return known[key]


def draw_thresholds(m, rate, blocks=1 << 20, chunk=1 << 14):
    """T_lo and T_hi in Q4.12 for a channel false-alarm rate."""
    rng = np.random.default_rng(20260)
    sk = np.empty(blocks)
    for start in range(0, blocks, chunk):
        p = rng.standard_exponential((chunk, m))
        s1 = p.sum(axis=1)
        s2 = (p * p).sum(axis=1)
        sk[start:start + chunk] = (m + 1) / (m - 1) * (m * s2 / s1 ** 2 - 1)
    rate_pol = 1 - np.sqrt(1 - rate)
    sk_lo = np.quantile(sk, rate_pol / 2)
    sk_hi = np.quantile(sk, 1 - rate_pol / 2)
    r_lo = 1 + sk_lo * (m - 1) / (m + 1)
    r_hi = 1 + sk_hi * (m - 1) / (m + 1)
    return max(0, int(round(4096 * r_lo))), min(65534, int(round(4096 * r_hi)))


# KURTOSIS TEST

def polarization_flag(s1, s2, m, shift, t_lo, t_hi):
    s1 = int(s1)
    s2 = int(s2)
    if s2 == S2_MAX:
        return True
    if s1 == 0:
        return False
    e = s1.bit_length() - 16
    mantissa = s1 >> e if e > 0 else s1 << -e
    q = (mantissa * mantissa) >> 16
    lhs = (m * s2) << (shift + 12 + 32)
    upper = t_hi != 65535 and lhs > (t_hi * q) << (16 + 2 * e + 32)
    lower = lhs < (t_lo * q) << (16 + 2 * e + 32)
    return upper or lower


def s2_sum(power, shift):
    square = power.astype(np.int64) ** 2
    if shift:
        terms = (square + (1 << (shift - 1))) >> shift
    else:
        terms = square
    return np.minimum(terms.sum(axis=0), S2_MAX)


# MODEL

def run_model(frames, configs, seed, with_power):
    count = len(frames)
    restart = [i == 0 or frames[i]['gap'] > 0
               or frames[i]['config_count'] != frames[i - 1]['config_count']
               for i in range(count)]
    starts = [i for i in range(count) if restart[i]]
    segments = list(zip(starts, starts[1:] + [count]))

    if with_power:
        spectra = [f['spectrum'] for f in frames]
        xx_all, yy_all, _, _ = stokes(seed, spectra, np.arange(CHANNELS),
                                      [f['level'] for f in frames], [f['mode'] for f in frames])
        masked = np.zeros((count, CHANNELS), dtype=np.int64)

    events = []
    flagged_total = 0
    for first, end in segments:
        cfg = configs[frames[first]['config']]
        m, shift, t_lo, t_hi, length = cfg
        blocks_per_integ = length // m
        dumps = {}  # (record, block) -> (release frame, words, counts)
        last_integ = {}  # block -> integration open at the end of the run
        for block in range(BLOCKS):
            channels = np.arange(block * BLOCK_CHANNELS, (block + 1) * BLOCK_CHANNELS)
            start = first + block * length // BLOCKS
            sk_index = 0
            integ = None
            mask_row = None
            while True:
                sk_first = start + sk_index * m
                sk_last = sk_first + m - 1
                release = sk_last + 1
                if release >= end:
                    break
                span = frames[sk_first:sk_last + 1]
                xx, yy, re, im = stokes(seed, [f['spectrum'] for f in span], channels,
                                        [f['level'] for f in span], [f['mode'] for f in span])
                blanked = any(f['zero_filled'] or f['transition'] for f in span)
                s2x = s2_sum(xx, shift)
                s2y = s2_sum(yy, shift)
                s1x = xx.sum(axis=0)
                s1y = yy.sum(axis=0)
                saturated = (s2x == S2_MAX) | (s2y == S2_MAX)
                flags = np.array([polarization_flag(s1x[j], s2x[j], m, shift, t_lo, t_hi)
                                  or polarization_flag(s1y[j], s2y[j], m, shift, t_lo, t_hi)
                                  for j in range(BLOCK_CHANNELS)])
                keep = (~flags) & (not blanked)
                flagged = flags & (not blanked)
                flagged_total += int(flagged.sum())
                sums = np.stack([s1x, s1y, re.sum(axis=0), im.sum(axis=0)]) * keep
                stats = {
                    'diode': sum(f['diode'] for f in span),
                    'overflow': sum(f['overflow'] for f in span),
                    'saturation': sum(f['saturation'] for f in span),
                    'flags': (any(f['zero_filled'] for f in span),
                              any(f['transition'] for f in span),
                              any(f['overflow'] for f in span),
                              any(f['saturation'] for f in span)),
                    'tag': span[0],
                }
                record = sk_index // blocks_per_integ
                if sk_index % blocks_per_integ == 0:
                    if integ is not None:
                        dumps[(record - 1, block)] = integ
                    integ = {'sums': np.zeros((4, BLOCK_CHANNELS), dtype=np.int64),
                             'flag_count': np.zeros(BLOCK_CHANNELS, dtype=np.int64),
                             'blanked': 0, 'diode': 0, 'flagged': 0, 's2sat': 0,
                             'fresh': record == 0, 'overflow': 0, 'saturation': 0,
                             'flags': (False,) * 4, 'tag': stats['tag'], 'release': release,
                             'record': record, 'sk_blocks': 0}
                integ['sk_blocks'] += 1
                integ['sums'] += sums
                integ['flag_count'] += flagged
                integ['blanked'] += int(blanked)
                integ['diode'] += 0 if blanked else stats['diode']
                integ['flagged'] += int(flagged.sum())
                integ['s2sat'] += 0 if blanked else int(saturated.sum())
                integ['overflow'] += stats['overflow']
                integ['saturation'] += stats['saturation']
                integ['flags'] = tuple(a or b for a, b in zip(integ['flags'], stats['flags']))
                if with_power:
                    mask_row = flags.astype(np.int64)
                    masked[release:end, channels] = mask_row
                sk_index += 1
            last_integ[block] = integ
        records = sorted({r for (r, b) in dumps})
        for record in records:
            present = [b for b in range(BLOCKS) if (record, b) in dumps]
            assert present == list(range(len(present)))
            if len(present) < BLOCKS:
                events.append(('abort', len(present) * (BLOCK_CHANNELS // 4)))
                continue
            beats = []
            for block in range(BLOCKS):
                integ = dumps[(record, block)]
                for beat in range(BLOCK_CHANNELS // 4):
                    value = 0
                    for i in range(4):
                        j = 4 * beat + i
                        word = (int(integ['sums'][0, j]) & MASK32) \
                            | (int(integ['sums'][1, j]) & MASK32) << 32 \
                            | (int(integ['sums'][2, j]) & MASK32) << 64 \
                            | (int(integ['sums'][3, j]) & MASK32) << 96 \
                            | (int(integ['flag_count'][j]) & 0xFFFF) << 128
                        value |= word << (144 * i)
                    beats.append(value)
            events.append(('record', beats, header(dumps, record, length)))
        # A record complete in every block whose dump has not begun by the end
        # of the run leaves as one refused start beat, which happens at L = M.
        last = last_integ[BLOCKS - 1]
        if last is not None and (last['record'], 0) not in dumps:
            record = last['record']
            if all((record, b) in dumps or (last_integ[b] is not None
                                            and last_integ[b]['record'] == record
                                            and last_integ[b]['sk_blocks'] == blocks_per_integ)
                   for b in range(BLOCKS)):
                events.append(('lost', -1, 1, 0, RECORD_BYTES))
    power = None
    if with_power:
        power = []
        for i, f in enumerate(frames):
            power.append('F %012x' % f['spectrum'])
            stokes_i = xx_all[i] + yy_all[i]
            for beat in range(FRAME_BEATS):
                bits = 0
                value = 0
                for k in range(4):
                    bits |= int(masked[i, 4 * beat + k]) << k
                    value |= int(stokes_i[4 * beat + k]) << (17 * k)
                power.append('%x %017x' % (bits, value))
    return events, power, flagged_total


def header(dumps, record, length):
    """Header fields in the order the testbench logs them."""
    block0 = dumps[(record, 0)]
    tag = block0['tag']
    zf, dt, ov, sat = block0['flags']
    fields = [tag['spectrum'], tag['pps'], tag['offset'], tag['config_count'],
              tag['diode'] & 1, int(zf), int(dt), int(ov), int(sat), int(block0['fresh']),
              length, block0['overflow'], block0['saturation'],
              sum(dumps[(record, b)]['flagged'] for b in range(BLOCKS)),
              sum(dumps[(record, b)]['blanked'] for b in range(BLOCKS)),
              sum(dumps[(record, b)]['s2sat'] for b in range(BLOCKS)),
              0]
    for b in range(BLOCKS):
        fields += [dumps[(record, b)]['blanked'], dumps[(record, b)]['diode']]
    return fields


# CASES

# Complete records lost before their dump, counted by hand from the run lengths
LOST_RECORDS = {'lost_restart': 5, 'lost_stop': 6}

def frame_list(rng, segments, zero_fill_rate=0.02, diode_period=0, settle=0):
    """Frames for a list of (frames, config index, gap, level, mode) runs."""
    frames = []
    spectrum = int(rng.integers(0, 1 << 40))
    config_count = int(rng.integers(0, 1000))
    pps = int(rng.integers(0, 1 << 20))
    for run_frames, config, gap, level, mode in segments:
        config_count = (config_count + 1) & 0xFFFF
        for i in range(run_frames):
            diode = 0
            transition = 0
            if diode_period:
                phase = i % diode_period
                diode = int((i // diode_period) % 2)
                transition = int(i >= diode_period and phase < 3 + settle)
            frames.append({
                'gap': gap if i == 0 else 0,
                'config': config,
                'spectrum': spectrum,
                'pps': pps + spectrum // 3000,
                'offset': int((spectrum % 3000) * 1024),
                'config_count': config_count,
                'diode': diode,
                'zero_filled': int(rng.random() < zero_fill_rate),
                'transition': transition,
                'overflow': int(rng.random() < 0.03),
                'saturation': int(rng.integers(1, 500)) if rng.random() < 0.1 else 0,
                'level': level,
                'mode': mode,
            })
            spectrum += 1
    return frames


def make_case(name):
    rng = np.random.default_rng(sum(map(ord, name)))
    seed = int(rng.integers(1, 1 << 31))
    power = True
    t16 = thresholds(16, 0.01)
    if name == 'release':
        configs = {0: (16, 8, *t16, 64)}
        frames = frame_list(rng, [(700, 0, 3, 6, 0)], diode_period=128)
    elif name == 'm256':
        configs = {0: (256, 12, *thresholds(256, 0.01), 1024)}
        frames = frame_list(rng, [(4400, 0, 3, 6, 0)], zero_fill_rate=0.0005)
    elif name == 'restart':
        configs = {0: (16, 8, *t16, 64),
                   1: (64, 10, *thresholds(64, 0.05), 256),
                   2: (256, 12, 0, 65535, 512),
                   3: (16, 9, *thresholds(16, 0.002), 128)}
        frames = frame_list(rng, [(230, 0, 3, 6, 0), (700, 1, 0, 6, 0), (1400, 2, 0, 6, 0),
                                  (600, 3, 0, 6, 0)], zero_fill_rate=0.005)
    elif name == 'stop':
        configs = {0: (16, 8, *t16, 64), 1: (32, 9, *thresholds(32, 0.01), 128)}
        frames = frame_list(rng, [(170, 0, 3, 6, 0), (400, 0, 1, 6, 0), (211, 1, 2, 6, 0),
                                  (500, 1, 40, 6, 0)], zero_fill_rate=0.01)
    elif name == 's2sat':
        configs = {0: (256, 8, *thresholds(256, 0.01), 512), 1: (16, 4, *t16, 64)}
        frames = frame_list(rng, [(1900, 0, 3, 1, 0), (400, 1, 0, 2, 0)], zero_fill_rate=0.001)
    elif name == 'count':
        configs = {0: (16, 8, *t16, 64), 1: (32, 9, *thresholds(32, 0.05), 256)}
        frames = frame_list(rng, [(500, 0, 3, 6, 1), (900, 1, 0, 6, 1)], zero_fill_rate=0.02,
                            diode_period=96, settle=2)
    elif name in ('lost_restart', 'lost_stop'):
        # Runs of n spectra at L = M lose record r when n - rL is from 31L/16 + 1
        # to 2L. The lengths take both edges of that window for r = 0 and 1,
        # L = M = 128 once, and L = 2M inside the window that a mark set
        # without L = M would open.
        configs = {0: (64, 10, *thresholds(64, 0.05), 64),
                   1: (128, 11, 0, 65535, 128),
                   2: (64, 10, *thresholds(64, 0.05), 128)}
        runs = [(125, 0), (128, 0), (124, 0), (188, 0), (189, 0), (192, 0), (193, 0), (129, 0),
                (250, 1), (316, 2)]
        if name == 'lost_restart':
            runs += [(300, 0)]
            gaps = [3] + [0] * (len(runs) - 1)
        else:
            runs += [(192, 0)]
            gaps = [3, 4, 2, 7, 1, 5, 3, 2, 3, 3, 6]
        frames = frame_list(rng, [(n, config, gap, 6, 0) for (n, config), gap in zip(runs, gaps)],
                            zero_fill_rate=0.005)
    elif name == 'long':
        configs = {0: (256, 12, *thresholds(256, 0.01), 65536)}
        frames = frame_list(rng, [(65536 * 2 + 61440 + 300, 0, 3, 6, 1)], zero_fill_rate=0.0001)
        power = False
    else:
        raise SystemExit('unknown case ' + name)
    return configs, frames, seed, power


def write_case(name, directory):
    configs, frames, seed, power = make_case(name)
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, 'configs.txt'), 'w') as out:
        for index, (m, shift, t_lo, t_hi, length) in configs.items():
            out.write('%d %d %d %d %d %d\n' % (index, m, shift, t_lo, t_hi, length))
    with open(os.path.join(directory, 'frames.txt'), 'w') as out:
        for f in frames:
            out.write('%d %d %d %d %d %d %d %d %d %d %d %d %d\n' % (
                f['gap'], f['config'], f['spectrum'], f['pps'], f['offset'], f['config_count'],
                f['diode'], f['zero_filled'], f['transition'], f['overflow'], f['saturation'],
                f['level'], f['mode']))
    cycles = sum(f['gap'] for f in frames) + len(frames) * FRAME_BEATS + 1000
    with open(os.path.join(directory, 'args.txt'), 'w') as out:
        out.write('+seed=%d +max_cycles=%d%s\n' % (seed, cycles, ' +power' if power else ''))


# COMPARISON

def read_rtl_records(path):
    events = []
    current = None
    with open(path) as lines:
        for line in lines:
            kind, *rest = line.split()
            if kind == 'S':
                current = {'length': int(rest[0]), 'beats': []}
            elif kind == 'D':
                current['beats'].append(int(rest[0], 16))
            elif kind == 'E':
                events.append(('record', current['beats'], [int(v) for v in rest],
                               current['length']))
                current = None
            elif kind == 'A':
                events.append(('abort', len(current['beats']) if current else -1))
                current = None
            elif kind == 'L':
                events.append(('lost', len(current['beats']) if current else -1,
                               *[int(v) for v in rest]))
                current = None
    return events


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def check_case(name, directory):
    configs, frames, seed, power = make_case(name)
    expected, expected_power, expected_flagged = run_model(frames, configs, seed, power)
    rtl = read_rtl_records(os.path.join(directory, 'rtl_records.txt'))
    errors = []
    length = RECORD_BYTES

    if len(rtl) != len(expected):
        errors.append('%d record events, expected %d' % (len(rtl), len(expected)))
    for index, (got, want) in enumerate(zip(rtl, expected)):
        if got[0] != want[0]:
            errors.append('event %d is %s, expected %s' % (index, got[0], want[0]))
            continue
        if got[0] == 'abort':
            if got[1] != want[1]:
                errors.append('abort %d after %d beats, expected %d' % (index, got[1], want[1]))
            continue
        if got[0] == 'lost':
            if got != want:
                errors.append('lost record beat %d is %s, expected %s' % (index, got[1:], want[1:]))
            continue
        if got[3] != length:
            errors.append('record %d length %d' % (index, got[3]))
        if got[1] != want[1]:
            bad = [k for k, (a, b) in enumerate(zip(got[1], want[1])) if a != b]
            errors.append('record %d data differs in %d beats (first %s), %d beats' % (
                index, len(bad), bad[:1], len(got[1])))
        if got[2] != want[2]:
            names = HEADER_FIELDS + ['block_word'] * 32
            bad = ['%s %d/%d' % (names[k], a, b)
                   for k, (a, b) in enumerate(zip(got[2], want[2])) if a != b]
            errors.append('record %d header differs: %s' % (index, ', '.join(bad[:6])))

    # Count invariant, from the RTL records alone
    checked = 0
    if name in ('count', 'long'):
        for got in rtl:
            if got[0] != 'record':
                continue
            head = got[2]
            spectra = head[10]
            config = [c for c in configs.values() if c[4] == spectra]
            m = config[0][0]
            for beat_index, beat in enumerate(got[1]):
                block = beat_index // (BLOCK_CHANNELS // 4)
                blanked = head[17 + 2 * block]
                for i in range(4):
                    word = field(beat, 144 * i, 144)
                    im = field(word, 96, 32)
                    flag_count = field(word, 128, 16)
                    if im != spectra - m * (flag_count + blanked):
                        errors.append('count invariant broken at beat %d' % beat_index)
                    checked += 1
        if checked == 0:
            errors.append('no channel checked for the count invariant')

    summary = dict(line.split() for line in open(os.path.join(directory, 'rtl_summary.txt')))
    if int(summary['FLAGGED']) != expected_flagged:
        errors.append('flagged events %s, expected %d' % (summary['FLAGGED'], expected_flagged))
    if int(summary['BUSY']) != 0:
        errors.append('integrator still busy at the end')

    if power:
        got_power = open(os.path.join(directory, 'rtl_power.txt')).read().split('\n')[:-1]
        if len(got_power) != len(expected_power):
            errors.append('%d filterbank lines, expected %d' % (len(got_power), len(expected_power)))
        bad = [k for k, (a, b) in enumerate(zip(got_power, expected_power)) if a != b]
        if bad:
            errors.append('filterbank stream differs on %d lines, first %d: %s vs %s' % (
                len(bad), bad[0], got_power[bad[0]], expected_power[bad[0]]))

    records = sum(1 for e in expected if e[0] == 'record')
    aborts = sum(1 for e in expected if e[0] == 'abort')
    lost = sum(1 for e in expected if e[0] == 'lost')
    print('%s: %d records, %d aborted, %d lost, %d flagged channel blocks, %d invariant checks' % (
        name, records, aborts, lost, expected_flagged, checked))
    if records == 0:
        errors.append('case produced no record')
    if lost != LOST_RECORDS.get(name, 0):
        errors.append('model expects %d lost records, the case is built for %d' % (
            lost, LOST_RECORDS.get(name, 0)))
    for error in errors[:20]:
        print('  ' + error)
    print('%s: %s' % (name, 'FAIL' if errors else 'PASS'))
    return not errors


if __name__ == '__main__':
    command, case, directory = sys.argv[1:4]
    if command == 'gen':
        write_case(case, directory)
    elif command == 'check':
        sys.exit(0 if check_case(case, directory) else 1)
    else:
        raise SystemExit('usage: sk_model.py gen|check <case> <dir>')
