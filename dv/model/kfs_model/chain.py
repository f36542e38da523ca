import os
import sys

import numpy as np

from . import adc, backend, control, datapath, dma, ingress, regs, search
from .common import Sizes

SCRIPTS = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                        '..', '..', '..', 'scripts'))


def fft_latency(sizes):
    m = sizes.log2_points - 3
    return (1 << m) + m + 3 * ((m - 1) // 2) + 10


def sk_latency(sizes):
    # pin beat to the SK input: ingress, PFB, FFT, separation (one frame), Stokes
    return 8 + 7 + fft_latency(sizes) + sizes.frame_cycles + 6 + 7


class Result:
    pass


def resolve_adc(description, plan, sizes):
    """Moves scenario cycles behind the setup and places drops given by spectrum."""
    starts = [run['start'] for run in plan.runs]
    out = {'components': [], 'valid_drops': [], 'corruptions': []}
    for item in description.get('corruptions', []):
        out['corruptions'].append(dict(item, cycle=item['cycle'] + plan.offset))
    for item in description['components']:
        item = dict(item)
        if 'start_cycle' in item:
            item['start_cycle'] += plan.offset
        out['components'].append(item)
    for drop in description['valid_drops']:
        drop = dict(drop)
        if 'spectrum' in drop:
            run = drop.pop('run')
            if run >= len(starts):
                continue
            drop['cycle'] = starts[run] + drop.pop('spectrum') * sizes.frame_cycles + drop.pop('beat')
        else:
            drop['cycle'] += plan.offset
        out['valid_drops'].append(drop)
    return out


def default_coefficients(log2_points):
    if SCRIPTS not in sys.path:
        sys.path.insert(0, SCRIPTS)
    import gen_coefficients
    return gen_coefficients.stored_half(log2_points)


def filterbank_input(sizes, run, spectrum):
    """Cycle in which the frame_start beat of a spectrum of a run is at the
    filterbank input."""
    return run['start'] + spectrum * sizes.frame_cycles + sk_latency(sizes) \
        + control.SK_FILTERBANK_LATENCY


def search_runs(sizes, run, segments, items):
    """One search run per filterbank restart of a chain run. A commit ends a run
    at the next restart, a STOP in the cycle after the frame_end beat of the last
    spectrum, and a reset or the end of the case leaves it without a run end."""
    frame = sizes.frame_cycles
    out = []
    for index, segment in enumerate(segments):
        restart = filterbank_input(sizes, run, segment['A'])
        if index + 1 < len(segments):
            end = filterbank_input(sizes, run, segments[index + 1]['A'])
        elif run.get('end_beat') is not None and not run.get('reset'):
            end = filterbank_input(sizes, run, run['spectra'] - 1) + frame
        else:
            end = None
        own = [item for item in items if item['segment'] == index]
        channels = (sizes.channels >> segment['c'])
        values = np.stack([item['values'] for item in own]) if own else \
            np.zeros((0, channels), dtype=np.int64)
        closes = [filterbank_input(sizes, run, item['end_spectrum']) + frame - 1 for item in own]
        out.append(search.process(search.Run(
            sizes.points, segment, segment['cfg'], run.get('curve', {}), run.get('curve_count', 0),
            restart, end, segment['A'], values, closes, run.get('reset_cycle'))))
    return out


def simulate(sizes, plan, pins):
    """Runs every run of the plan through the chain; returns the two record streams.
    stats['search'] holds the search runs."""
    stats = {'spectra': 0, 'zero_filled_beats': 0, 'overrange_samples': 0,
             'saturation_spectra': 0, 'overflow_spectra': 0, 'search': []}
    sk = backend.SkIntegrator(sizes.channels)
    fb = backend.Filterbank(sizes.channels)
    streams = [[], []]
    last_reset = plan.resets[-1][0] if plan.resets else None
    for run in plan.runs:
        if last_reset is not None and run['start'] < last_reset:
            # counters restart at the reset, and records of this run are not listed
            saved = dict(stats)
            flagged = sk.flagged_channels
        fb.gain_table[:] = 0
        fb.offset_table[:] = 0
        for index, word in run['fb_table'].items():
            fb.set_entry(index, word)
        sk.records, fb.records, fb.segments = [], [], []
        last_count = None
        for spectrum in datapath.run_front(sizes, pins, run, run['coefficients'],
                                           plan.time_base, stats):
            if last_count is None or spectrum.tag['config_count'] != last_count:
                sk.restart(spectrum)
                fb.restart(spectrum)
                last_count = spectrum.tag['config_count']
            mask = sk.process(spectrum)
            fb.process(spectrum, mask)
        # a run cut off by a reset or by the end of the case sends no stop pulse
        sk.end_segment(stopped=run.get('end_beat') is not None and not run.get('reset'))
        fb.end_segment()
        stats['search'] += search_runs(sizes, run, fb.segments, fb.records)
        latency = sk_latency(sizes)
        frame = sizes.frame_cycles
        for ring, items in ((0, sk.records), (1, fb.records)):
            for item in items:
                item['start_cycle'] = run['start'] + item['start_spectrum'] * frame + latency + 20
                item['end_cycle'] = (run['start'] + item['end_spectrum'] * frame + latency
                                     + frame + 60)
                streams[ring].append(item)
        if last_reset is not None and run['start'] < last_reset:
            stats.update(saved)
            sk.flagged_channels = flagged
    stats['flagged_channels'] = sk.flagged_channels
    return streams, stats


def pattern_windows(plan, cycles):
    windows = []
    opened = None
    for access, enable in sorted(plan.align_changes) + [(cycles, 0)]:
        if enable and opened is None:
            opened = access
        elif not enable and opened is not None:
            windows.append((opened, access))
            opened = None
    return windows


def pattern_error_count(plan, pins, cycles):
    x, y, valid = pins
    beats = ingress.pattern_errors(x, y, valid, pattern_windows(plan, cycles))
    after = -1
    if plan.resets:
        cycle, length = plan.resets[-1]
        after = cycle + length
    near = beats[(beats >= cycles - 8) & (beats <= cycles + 64)]
    if len(near):
        raise ValueError('pattern error at pin beat %d meets the counter reads' % near[0])
    return int(((beats > after) & (beats < cycles)).sum())


def diode_transitions(plan, sizes, cycles):
    """Changes of the noise_diode pin: (cycle, level, run, spectrum)."""
    frame = sizes.frame_cycles
    out = []
    for run in plan.runs:
        count = run['spectra']
        loads = [(spectrum, cfg) for spectrum, _, cfg in run['configs'] if spectrum < count]
        on, _ = ingress.diode_states(count, loads)
        # the pin shows the state of pin beat v-2 in cycle v
        limit = cycles
        if run.get('reset_cycle') is not None:
            limit = min(limit, run['reset_cycle'] - 1)
        level = False
        for spectrum in range(count):
            if bool(on[spectrum]) != level:
                level = bool(on[spectrum])
                out.append((run['start'] + spectrum * frame + 2, int(level), run['index'],
                            spectrum))
        if level and run.get('end_beat') is not None:
            out.append((run['start'] + count * frame + 2, 0, run['index'], count))
        out = [item for item in out if item[2] != run['index'] or item[0] < limit]
    return out


def begun_totals(streams, after, end, latency):
    """Published plus dropped records per ring, which equal the records begun once
    the chain is idle and no record is left on the bus."""
    out = {}
    for ring in (0, 1):
        begun = [item for item in streams[ring]
                 if (after is None or item['start_cycle'] >= after) and item['start_cycle'] < end]
        for item in begun:
            if item['kind'] != 'record':
                continue
            settled = item['end_cycle'] + dma.record_words(item) + latency + 1000
            if settled >= end:
                raise ValueError('ring %d record %d may still be on the bus in cycle %d'
                                 % (ring, item.get('first_spectrum', -1), end))
        out['STAT_PUBLISHED%d+STAT_DROPPED%d' % (ring, ring)] = len(begun)
    return out


def judge_before_reset(plan, streams, host, halts, latency, reset_at):
    """Expected records and DMA counters of the stretch from the reset before the last
    one (or the beginning) to the last reset, judged as in a case without reset."""
    previous = max([cycle for cycle, _ in plan.resets if cycle < reset_at], default=None)
    records = []
    dropped = [0, 0]
    halt = next((f for f in halts if (previous is None or f['request'] > previous)
                 and f['request'] < reset_at), None)
    stretch = dict(host, halt=halt, list_before_reset=False)
    for ring in (0, 1):
        items = [item for item in streams[ring] if item['start_cycle'] < reset_at
                 and (previous is None or item['start_cycle'] >= previous + 1000)]
        for item in items:
            if item['kind'] == 'record' \
                    and item['end_cycle'] + dma.record_words(item) + latency + 1000 >= reset_at:
                raise ValueError('ring %d record %d ends too near the reset in cycle %d to be '
                                 'judged' % (ring, item.get('first_spectrum', -1), reset_at))
        records.append(dma.assign(items, ring, stretch, reset_at, latency, None,
                                  dropped=dropped))
    stats = {'STAT_AXI_ERRORS': halt['events'] if halt else 0}
    for ring in (0, 1):
        certain = sum(1 for r in records[ring] if r['flag'] == 'must')
        uncertain = len(records[ring]) - certain
        stats['STAT_PUBLISHED%d' % ring] = (certain, certain + uncertain)
        stats['STAT_DROPPED%d' % ring] = (dropped[ring], dropped[ring] + uncertain)
    stats.update(begun_totals(streams, previous, reset_at, latency))
    return records, stats


def fill_search_reads(plan, results):
    """Fills in, in access order, the reads of the search registers and the search
    bits of the IRQ_STATUS reads that the model fills in, and checks the values a
    case gives. Returns the registers, whose queue is left as the reads leave it."""
    registers = search.Registers(results, [cycle for cycle, _ in plan.resets], plan.irq_clears,
                                 plan.stats_clears)
    irq_reads = dict(plan.irq_reads)
    for index, (access, entry) in enumerate(zip(plan.access, plan.timeline)):
        if entry[1] != 'R':
            continue
        if index in irq_reads:
            bits = (search.IRQ_SEARCH_REFUSED | search.IRQ_CANDIDATE) & irq_reads[index]
            value = registers.irq(access) & bits
            plan.timeline[index] = tuple(entry[:3]) + (entry[3] | value, entry[4] | bits) \
                + tuple(entry[5:])
            continue
        name = regs.name_of(entry[2])
        if name not in regs.SEARCH_READS:
            continue
        value = registers.read(access, name)
        expected = entry[3]
        if isinstance(expected, tuple):
            if len(expected) > 2 and expected[2] == 'queue':
                registers.levels[expected[3]] = value
            plan.timeline[index] = tuple(entry[:3]) + (value,) + tuple(entry[4:])
        elif (value ^ expected) & entry[4]:
            raise ValueError('read of %s in cycle %d expects 0x%X, the model gives 0x%X'
                             % (name, access, expected & entry[4], value & entry[4]))
    return registers


def uses_search(plan, results):
    """A case that enables the search or reads the queue, whose expected counters
    then include STAT_CANDIDATES_DROPPED."""
    names = set(regs.SEARCH_READS) - {'SEARCH_STATUS'}
    return any(r.settings['enable'] for r in results) \
        or any(regs.name_of(entry[2]) in names for entry in plan.timeline)


def run_case(case):
    """Plans and runs a case. A queue readout without a given size reads as many
    entries as its level read finds, so the case is run again until every such
    readout keeps its size."""
    sizes = Sizes(case['log2_points'])
    readouts = control.queue_readouts(case)
    case = dict(case, queue_counts=dict(case.get('queue_counts', {})))
    for _ in range(8):
        result = _run_case(case, sizes)
        levels = result.search_registers.levels
        found = {name: levels.get(name, 0) for name, entries in readouts.items()
                 if entries is None}
        if all(case['queue_counts'].get(name, 0) == level for name, level in found.items()):
            return result
        case['queue_counts'].update(found)
    raise ValueError('queue readouts do not settle: %s' % case['queue_counts'])


def _run_case(case, sizes):
    plan = control.plan(case, sizes)
    cycles = plan.cycles
    description = resolve_adc(case['adc'], plan, sizes)
    x, y, valid = adc.build_stream(description, cycles, case['seed'])
    streams, stats = simulate(sizes, plan, (x, y, valid))
    if case.get('histogram_reads'):
        # the expected bins are known only now, so the reads join a second pass
        counts = [c for run in plan.runs for c in run.get('histogram_counts', [])]
        case = dict(case)
        case['timeline'] = list(case['timeline'])
        for read_cycle, values in zip(case['histogram_reads'], counts):
            case['timeline'] += regs.histogram_reads(read_cycle, values)
        case['histogram_reads'] = []
        plan = control.plan(case, sizes)
        streams, stats = simulate(sizes, plan, (x, y, valid))
    registers = fill_search_reads(plan, stats['search'])
    if uses_search(plan, stats['search']):
        stats['candidates_dropped'] = registers.finish(cycles)
    host = dict(case['host'])
    host['ring_changes'] = plan.ring_changes
    host['points'] = sizes.points
    if host['tail_policy'].startswith('hold_until_cycle'):
        host['tail_policy'] = 'hold_until_cycle %d' % (int(host['tail_policy'].split()[1])
                                                      + plan.offset)
    if host.get('axi_stall'):
        first = plan.runs[0]['start']
        host['axi_stall'] = [(first + spectrum * sizes.frame_cycles + offset, length)
                             for spectrum, offset, length in host['axi_stall']]
    latency = case['axi']['max_latency']
    error_at = dma.error_time(streams, case['axi'].get('error_burst'))
    reset_at = case['resets'][-1][0] + plan.offset if case['resets'] else None
    host['axi_fault'] = plan.faults
    halts = [fault for fault in plan.faults if fault['halts']]
    if error_at is not None and halts:
        raise ValueError('an error burst together with an AXI fault is not modelled')
    result = Result()
    stats['dropped'] = [0, 0]
    final = dict(host, halt=next((f for f in halts if reset_at is None
                                  or f['request'] > reset_at), None))
    if host.get('judge_before_reset'):
        final['list_before_reset'] = False
    result.records = [dma.assign(streams[ring], ring, final, cycles, latency, error_at,
                                 reset_at, stats['dropped']) for ring in (0, 1)]
    earlier = [[], []]
    result.stats_before_reset = None
    if host.get('judge_before_reset') and reset_at is not None:
        earlier, result.stats_before_reset = judge_before_reset(plan, streams, host, halts,
                                                                latency, reset_at)
    result.host = host
    # the testbench watchdog must outlast the longest quiet stretch of the case
    marks = sorted([e[0] for e in plan.timeline] + [item['end_cycle'] for stream in streams
                                                     for item in stream] + [0, cycles])
    quiet = max(b - a for a, b in zip(marks, marks[1:]))
    result.watchdog = max(200000, quiet + 100000)
    stats['pattern_errors'] = pattern_error_count(plan, (x, y, valid), cycles)
    errors = int(error_at is not None) + (final['halt']['events'] if final['halt'] else 0)
    result.stats = plan.expected_stats(plan, stats, result.records, errors)
    result.records = [earlier[ring] + result.records[ring] for ring in (0, 1)]
    if final['halt'] is not None or result.stats_before_reset is not None:
        result.stats.update(begun_totals(streams, reset_at, cycles, latency))
    result.diode = diode_transitions(plan, sizes, cycles)
    result.timeline = plan.timeline
    result.pps = plan.pps
    result.resets = [(cycle + plan.offset, length) for cycle, length in case['resets']]
    result.plan = plan
    result.search = stats['search']
    result.search_registers = registers
    result.cycles = cycles
    result.adc_x, result.adc_y, result.adc_valid = x, y, valid
    return result
