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


def write_irq(path, plan, sizes, search_registers=None):
    with open(path, 'w') as f:
        f.write(''.join(line + '\n' for line in control.expected_irq(plan, sizes,
                                                                     search_registers)))


def main():
    parser = argparse.ArgumentParser(description='Writes the stimulus and expected records of one scenario.')
    parser.add_argument('name')
    parser.add_argument('outdir')
    args = parser.parse_args()

    case = scenario.load(args.name)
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
    write_irq(os.path.join(args.outdir, 'expected_irq.txt'), result.plan, Sizes(case['log2_points']),
              result.search_registers)
    print('%s: %d cycles, ring 0 %d records, ring 1 %d records' % (
        args.name, result.cycles, len(result.records[0]), len(result.records[1])))


if __name__ == '__main__':
    main()
