import numpy as np

from . import regs

PPS_TOLERANCE = 2
PPS_FIRST = 100


class Plan:
    pass


def pps_period(sizes):
    # a period that is no multiple of the frame keeps the latched offsets moving
    return 20 * sizes.frame_cycles + 7


def setup_entries(case, sizes, with_pps=True):
    """Writes that open every scenario and follow every reset: PPS checker,
    PFB coefficients, filterbank gains and both rings."""
    entries = []
    if with_pps:
        entries += [(0, 'W', a, d) for a, d in regs.pps_writes(pps_period(sizes), PPS_TOLERANCE)]
    if case['coefficients'] == 'default':
        from .chain import default_coefficients
        values = default_coefficients(sizes.log2_points)
        import gen_coefficients
        order = gen_coefficients.write_order(sizes.log2_points)
        entries += regs.table_load('pfb', [(i, int(values[i]) & 0x3FFFF) for i in order])
    if case.get('fb_table'):
        entries += regs.table_load('fb', sorted(case['fb_table'].items()))
    host = case['host']
    for ring in (0, 1):
        if host.get('rings_enabled', True):
            entries += [(0, 'W', a, d) for a, d in regs.ring_writes(
                ring, host['ring%d_base' % ring], host['ring%d_size' % ring])]
    return entries


def schedule(entries):
    """Access cycle of every entry; each starts at its cycle or after the previous one."""
    free = 0
    out = []
    for entry in entries:
        begin = max(entry[0], free)
        wait = regs.access_wait(entry)
        access = begin + 1 + wait
        free = access + 1
        out.append((access, entry))
    return out


def setup_length(entries):
    return schedule(entries)[-1][0] + 1 if entries else 0


def resolve(case, entries, sizes):
    """Places at_spectrum entries from the start beats of the runs."""
    frame = sizes.frame_cycles
    extra = []
    for _ in range(4):
        merged = sorted(entries + extra, key=lambda e: e[0])
        starts = [access + regs.START_LATENCY for access, e in schedule(merged)
                  if e[1] == 'W' and regs.is_start(e[2], e[3])]
        new = []
        for item in case['timeline']:
            if item[0] != 'at_spectrum':
                continue
            _, spectrum, offset, what, args, fields = item
            run = fields.get('run', 0)
            if run >= len(starts):
                continue
            new += regs.entries_for(starts[run] + spectrum * frame + offset, what, args, fields)
        if new == extra:
            break
        extra = new
    return sorted(entries + extra, key=lambda e: e[0])


class TimeBase:
    """PPS checker and time base of the control unit for a list of edges."""

    def __init__(self, edges, period_writes, tolerance):
        self.accepted = []   # (edge cycle, count)
        self.lock_cycle = {}
        writes = sorted(period_writes)
        for index, (write, period) in enumerate(writes):
            end = writes[index + 1][0] if index + 1 < len(writes) else None
            count = 0
            reference = None
            locked = False
            good = 0
            for pin in edges:
                edge = pin + 1
                if edge <= write or (end is not None and edge > end):
                    continue
                if reference is not None and edge - reference > period + tolerance:
                    if locked:
                        raise ValueError('missing PPS edges are not modelled')
                    reference = None
                if reference is None:
                    reference = edge
                    good = 0
                    continue
                if period - tolerance <= edge - reference <= period + tolerance:
                    good += 1
                    reference = edge
                    # the second consecutive good edge is the first accepted one
                    if locked or good >= 2:
                        locked = True
                        count += 1
                        self.accepted.append((edge, count, write))
                elif not locked:
                    reference = edge
                    good = 0

    def __call__(self, beat):
        best = None
        for edge, count, write in self.accepted:
            if edge <= beat:
                best = (edge, count)
        if best is None:
            raise ValueError('spectrum before the first accepted PPS edge at pin beat %d' % beat)
        return best[1], (8 * (beat - best[0])) & 0xFFFFFFFF


def plan(case, sizes):
    frame = sizes.frame_cycles
    setup = setup_entries(case, sizes)
    offset = max(setup_length(setup) + 256, case.get('setup_cycles', 0))
    body = [(e[0] + offset,) + tuple(e[1:]) for e in case['timeline'] if e[0] != 'at_spectrum']
    resets = [(cycle + offset, length) for cycle, length in case['resets']]
    for cycle, length in resets:
        # registers are back at their defaults and RAM contents are not relied on
        after = setup_entries(case, sizes)
        body += [(cycle + length + 16,) + tuple(e[1:]) for e in after]
    entries = resolve(case, sorted(setup + body, key=lambda e: e[0]), sizes)
    cycles = case['cycles'] + offset

    result = Plan()
    result.runs = []
    result.offset = offset
    result.events = []
    result.resets = resets
    shadow = dict(regs.RESET_CFG)
    live = dict(regs.RESET_LIVE)
    tables = {'pfb': {}, 'fb': {}}
    table_index = {'pfb': 0, 'fb': 0}
    commit_spectrum = 0
    config_count = 0
    pending = None
    running = None
    period_writes = []
    tolerance = 0

    def close(run, last):
        run['spectra'] = last + 1
        result.runs.append(run)

    reset_queue = sorted(resets)
    timeline = []
    for access, entry in schedule(entries):
        timeline.append(entry)
        while reset_queue and reset_queue[0][0] < access:
            cycle, _ = reset_queue.pop(0)
            if running is not None and running.get('end_beat') is None:
                close(running, max(0, (cycle - running['start']) // frame - 1))
                running['reset'] = True
            running = None
            shadow = dict(regs.RESET_CFG)
            live = dict(regs.RESET_LIVE)
            table_index = {'pfb': 0, 'fb': 0}
            commit_spectrum = 0
            config_count = 0
            pending = None
            result.events.append(('reset', cycle))
        if entry[1] != 'W':
            continue
        if running is not None and running.get('end_beat') is not None \
                and access > running['end_beat'] + 8 * frame:
            running = None
        for kind, *payload in regs.decode(entry[2], entry[3]):
            if kind == 'shadow':
                if pending is None:
                    shadow[payload[0]] = payload[1]
            elif kind == 'live':
                live[payload[0]] = payload[1]
            elif kind == 'histogram_start':
                if running is not None:
                    running.setdefault('histograms', []).append(
                        (access, live['histogram_cycles']))
            elif kind == 'pps_period':
                period_writes.append((access, payload[0]))
            elif kind == 'pps_tolerance':
                tolerance = payload[0]
            elif kind == 'table_index':
                table_index[payload[0]] = payload[1]
            elif kind == 'table_data':
                if running is None:
                    tables[payload[0]][table_index[payload[0]]] = payload[1]
                    table_index[payload[0]] += 1
            elif kind == 'commit_spectrum':
                half, value = payload
                if half == 'lo':
                    commit_spectrum = (commit_spectrum & ~0xFFFFFFFF) | value
                else:
                    commit_spectrum = (commit_spectrum & 0xFFFFFFFF) | (value << 32)
            elif kind == 'start':
                if running is not None:
                    result.events.append(('start refused', access))
                    continue
                beat = access + regs.START_LATENCY
                config_count = (config_count + 1) & 0xFFFF
                configs = [(0, config_count, dict(shadow))]
                if pending is not None:
                    if pending['A'] == 0:
                        configs[0] = (0, config_count, pending['cfg'])
                    else:
                        config_count = (config_count + 1) & 0xFFFF
                        configs.append((pending['A'], config_count, pending['cfg']))
                    pending = None
                running = {'index': len(result.runs), 'start': beat, 'configs': configs,
                           'coefficients': _coefficients(tables['pfb'], sizes),
                           'fb_table': dict(tables['fb']),
                           'overrange_level': live['overrange_level'],
                           'after_reset': bool(result.resets) and any(
                               cycle < access for cycle, _ in result.resets)}
                result.events.append(('start', access, beat))
            elif kind == 'stop':
                if running is None or running.get('end_beat') is not None:
                    continue
                beat = access + regs.STOP_LATENCY
                last = max(0, (beat - running['start']) // frame)
                running['end_beat'] = running['start'] + (last + 1) * frame
                close(running, last)
                # an untaken commit is cancelled, a taken one already sits in configs
                pending = None
                result.events.append(('stop', access, last))
            elif kind == 'arm':
                cfg = dict(shadow)
                a = commit_spectrum
                if running is None or running.get('end_beat') is not None:
                    pending = {'A': a, 'cfg': cfg}
                    result.events.append(('arm', access, a, 'while stopped'))
                    continue
                first_open = max(0, -(-(access - running['start']) // frame))
                if a >= first_open:
                    config_count = (config_count + 1) & 0xFFFF
                    running['configs'].append((a, config_count, cfg))
                    result.events.append(('arm', access, a, 'taken'))
                else:
                    result.events.append(('arm', access, a, 'late'))
    if running is not None and running.get('end_beat') is None:
        last = (cycles - running['start']) // frame - 1
        close(running, max(last, 0))

    if case['pps']:
        pps = sorted(cycle + offset for cycle in case['pps'])
    else:
        pps = list(range(PPS_FIRST, cycles, pps_period(sizes)))
    result.pps = pps
    result.timeline = timeline
    result.cycles = cycles
    result.time_base = TimeBase(pps, period_writes, tolerance)
    result.expected_stats = _stats
    return result


def _coefficients(table, sizes):
    values = np.zeros(2 * sizes.points, dtype=np.int64)
    for index, word in table.items():
        if index < 2 * sizes.points:
            value = word & 0x3FFFF
            values[index] = value - (1 << 18) if value >> 17 else value
    return values


def _stats(stats, records, streams, error_injected):
    out = {'STAT_SPECTRA': stats['spectra'],
           'STAT_ZERO_FILLED': stats['zero_filled_beats'],
           'STAT_OVERRANGE': stats['overrange_samples'],
           'STAT_SATURATION': stats['saturation_spectra'],
           'STAT_FLAGGED': stats['flagged_channels'],
           'STAT_PATTERN_ERRORS': 0,
           'STAT_PPS_MISSING': 0,
           'STAT_PPS_DOUBLED': 0,
           'STAT_AXI_ERRORS': 1 if error_injected else 0}
    for ring in (0, 1):
        if all(r['flag'] == 'must' for r in records[ring]):
            out['STAT_PUBLISHED%d' % ring] = len(records[ring])
            out['STAT_DROPPED%d' % ring] = stats['dropped'][ring]
    return out
