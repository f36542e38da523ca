#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kfs_model import adc, chain, control, scenario  # noqa: E402
from kfs_model.common import Sizes  # noqa: E402


def write_apb(path, timeline):
    with open(path, 'w') as f:
        for entry in timeline:
            if entry[1] == 'W':
                extra = ''.join(' ' + flag for flag in entry[4:])
                f.write('%d W %X %X%s\n' % (entry[0], entry[2], entry[3] & 0xFFFFFFFF, extra))
            else:
                cycle, _, addr, expected, mask = entry[:5]
                extra = ''.join(' ' + flag for flag in entry[5:])
                f.write('%d R %X %X %X%s\n' % (cycle, addr, expected & 0xFFFFFFFF,
                                                mask & 0xFFFFFFFF, extra))


def write_records(path, records):
    with open(path, 'w') as f:
        for record in records:
            data = record['data']
            f.write('R %X %d %s\n' % (record['first_spectrum'], len(data), record['flag']))
            for beat in range(0, len(data), 16):
                f.write('%032X\n' % int.from_bytes(data[beat:beat + 16], 'little'))


def write_stats(path, stats):
    with open(path, 'w') as f:
        for name, value in stats.items():
            if isinstance(value, tuple):
                f.write('%s in %d %d\n' % (name, value[0], value[1]))
            else:
                f.write('%s = %d\n' % (name, value))


def observed_starts(case, path):
    """Start beats of the runs whose START was held while the chain drained, from
    the PPS count and sample offset in the headers of their published records
    (a record log of a first pass over the same stimulus)."""
    sizes = Sizes(case['log2_points'])
    frame = sizes.frame_cycles
    seen = []
    with open(path) as f:
        for line in f:
            ring, spectrum, count, pps_count, offset = line.split()
            seen.append((int(ring), int(spectrum, 16), int(count), int(pps_count), int(offset)))
    observed = {}
    for _ in range(8):
        case = dict(case, observed_starts=dict(observed))
        plan = control.plan(case, sizes)
        runs = [run for run in plan.runs if run.get('start_how') == 'provisional']
        if not runs:
            return observed
        run = runs[0]
        count = run['configs'][0][1]
        records = sorted(item for item in seen if item[2] == count)
        if not records:
            raise ValueError('run %d (config count %d) published no record to observe its start'
                             % (run['index'], count))
        beats = set()
        for ring, spectrum, _, pps_count, offset in records:
            first = run['start_access'] + spectrum * frame
            last = first + (control.DRAIN_FRAMES + 8) * frame
            found = [beat for beat in range(first, last)
                     if plan.time_base(beat) == (pps_count, offset)]
            if len(found) != 1:
                raise ValueError('ring %d record %d of run %d: PPS count %d offset %d is no pin '
                                 'beat within %d frames of the START' % (
                                     ring, spectrum, run['index'], pps_count, offset,
                                     control.DRAIN_FRAMES + 8))
            beats.add(found[0] - spectrum * frame)
        if len(beats) != 1:
            raise ValueError('run %d: the records disagree on the start beat: %s'
                             % (run['index'], sorted(beats)))
        observed[run['index']] = beats.pop()
        print('run %d: start observed at pin beat %d (START in cycle %d)'
              % (run['index'], observed[run['index']], run['start_access']))
    raise ValueError('too many held starts')


def main():
    parser = argparse.ArgumentParser(description='Writes the stimulus and expected records of one scenario.')
    parser.add_argument('name')
    parser.add_argument('outdir')
    parser.add_argument('--record-log', help='record headers of a first pass, for held starts')
    args = parser.parse_args()

    case = scenario.load(args.name)
    if args.record_log:
        case['observed_starts'] = observed_starts(case, args.record_log)
    result = chain.run_case(case)
    os.makedirs(args.outdir, exist_ok=True)

    adc.write_hex(os.path.join(args.outdir, 'adc.hex'), result.adc_x, result.adc_y, result.adc_valid)
    write_apb(os.path.join(args.outdir, 'apb.txt'), result.timeline)
    with open(os.path.join(args.outdir, 'pps.txt'), 'w') as f:
        f.write(''.join('%d\n' % cycle for cycle in result.pps))
    host, axi = result.host, case['axi']
    config = {
        'log2_points': case['log2_points'],
        'cycles': result.cycles,
        'ring0_base': '%X' % host['ring0_base'],
        'ring0_size': '%X' % host['ring0_size'],
        'ring1_base': '%X' % host['ring1_base'],
        'ring1_size': '%X' % host['ring1_size'],
        'tail_policy': host['tail_policy'],
        'axi_ready_low_percent': axi['ready_low_percent'],
        'axi_max_latency': axi['max_latency'],
        'axi_error_burst': axi['error_burst'],
        'seed': case['seed'],
        'watchdog_cycles': result.watchdog,
    }
    for cycle, length in result.resets:
        config.setdefault('reset_cycles', [])
        config['reset_cycles'].append('%d:%d' % (cycle, length))
    if 'reset_cycles' in config:
        config['reset_cycles'] = ','.join(config['reset_cycles'])
    if host.get('axi_stall'):
        config['axi_stall'] = ','.join('%d:%d' % stall for stall in host['axi_stall'])
    if host.get('axi_fault'):
        config['axi_fault'] = ','.join('%d:%s:%d' % (fault['request'], fault['kind'],
                                                     fault['latest'])
                                       for fault in host['axi_fault'])
    config.update(case.get('testbench', {}))
    held = [run for run in result.plan.runs if run.get('start_how') == 'provisional']
    if held:
        # a second pass takes the start from the first pass's record headers
        config['observe'] = 'starts'
    if case.get('observed_starts'):
        config['observed_starts'] = ','.join('%d:%d' % item
                                             for item in sorted(case['observed_starts'].items()))
    with open(os.path.join(args.outdir, 'tb.cfg'), 'w') as f:
        f.write(''.join('%s=%s\n' % (key, value) for key, value in config.items()))
    write_records(os.path.join(args.outdir, 'expected_ring0.txt'), result.records[0])
    write_records(os.path.join(args.outdir, 'expected_ring1.txt'), result.records[1])
    write_stats(os.path.join(args.outdir, 'expected_stats.txt'), result.stats)
    before = os.path.join(args.outdir, 'expected_stats_before_reset.txt')
    if os.path.exists(before):
        os.remove(before)
    if result.stats_before_reset is not None:
        write_stats(before, result.stats_before_reset)
    with open(os.path.join(args.outdir, 'expected_diode.txt'), 'w') as f:
        f.write('until %d\n' % result.cycles)
        f.write(''.join('%d %d %d %d\n' % item for item in result.diode))
    with open(os.path.join(args.outdir, 'expected_irq.txt'), 'w') as f:
        f.write(''.join(line + '\n' for line in control.expected_irq(
            result.plan, Sizes(case['log2_points']))))
    print('%s: %d cycles, ring 0 %d records, ring 1 %d records' % (
        args.name, result.cycles, len(result.records[0]), len(result.records[1])))


if __name__ == '__main__':
    main()
