#!/usr/bin/env python3
"""Writes a case for the testbench self-test against the stand-in kfs_top."""
import os
import random
import sys

RING_BLOCK = 0x300  # RINGr registers of the Interface note
RING_STRIDE = 0x40
OFFSET_CONTROL, OFFSET_BASE_LO, OFFSET_BASE_HI, OFFSET_SIZE = 0x0, 0x4, 0x8, 0xC
SELF_START = 0xF100
RECORD_LENGTH = (776, 256)
RECORD_PERIOD = (700, 300)
RING_BASE = (0x10000000, 0x20000000)
RING_SIZE = (0x2000, 0x1000)
HEADER_BYTES = 128
MAGIC = 0x4B46


def record_lines(ring, index, drops):
    length = RECORD_LENGTH[ring]
    header = [0] * 32
    for word in range(32):
        header[word] = index * 256 + word
    header[0] = (MAGIC << 16) | (1 << 8) | ring
    header[1] = length
    header[2] = index * 16 if ring == 0 else index
    header[3] = 0
    header[7] = drops
    data = b''.join(word.to_bytes(4, 'little') for word in header)
    data += bytes((offset * 3 + index * 5 + ring * 11) % 251 for offset in range(length - HEADER_BYTES))
    data += bytes((-len(data)) % 16)
    return [int.from_bytes(data[i:i + 16], 'little') for i in range(0, len(data), 16)]


def main():
    outdir, variant = sys.argv[1], sys.argv[2] if len(sys.argv) > 2 else 'plain'
    os.makedirs(outdir, exist_ok=True)
    cycles = 30000
    rng = random.Random(7)

    # ADC lines with a few invalid cycles
    valid_total = 0
    with open(os.path.join(outdir, 'adc.hex'), 'w') as f:
        for cycle in range(cycles):
            valid = 3 if cycle % 97 else 2
            valid_total += valid == 3
            f.write('%X %016X %016X\n' % (valid, rng.getrandbits(64), rng.getrandbits(64)))

    # Register timeline
    starts = [100]
    lines = []

    def setup(cycle):
        for ring in range(2):
            block = RING_BLOCK + ring * RING_STRIDE
            lines.append('%d W %X %X' % (cycle, block + OFFSET_BASE_LO, RING_BASE[ring] & 0xFFFFFFFF))
            lines.append('%d W %X %X' % (cycle, block + OFFSET_BASE_HI, RING_BASE[ring] >> 32))
            lines.append('%d W %X %X' % (cycle, block + OFFSET_SIZE, RING_SIZE[ring]))
            lines.append('%d W %X 1' % (cycle, block + OFFSET_CONTROL))
        lines.append('%d R %X %X FFFF' % (cycle, RING_BLOCK + OFFSET_SIZE, RING_SIZE[0]))

    setup(10)
    lines.append('%d W %X 1' % (starts[0], SELF_START))
    resets = []
    if variant == 'reset':
        resets.append((15000, 16))
        setup(15100)
        starts.append(15200)
        lines.append('%d W %X 1' % (starts[1], SELF_START))
    if variant == 'bad_read':
        lines.append('%d R %X 1234 FFFF' % (200, RING_BLOCK + OFFSET_SIZE))
    with open(os.path.join(outdir, 'apb.txt'), 'w') as f:
        f.write(''.join(line + '\n' for line in lines))
    with open(os.path.join(outdir, 'pps.txt'), 'w') as f:
        f.write('500\n1500\n')

    hold = 12000 if variant == 'hold' else None
    config = {
        'log2_points': 10, 'cycles': cycles,
        'ring0_base': '%X' % RING_BASE[0], 'ring0_size': '%X' % RING_SIZE[0],
        'ring1_base': '%X' % RING_BASE[1], 'ring1_size': '%X' % RING_SIZE[1],
        'tail_policy': 'follow' if hold is None else 'hold_until_cycle %d' % hold,
        'axi_ready_low_percent': 40, 'axi_max_latency': 768, 'axi_error_burst': -1, 'seed': 3,
    }
    if resets:
        config['reset_cycles'] = ','.join('%d:%d' % item for item in resets)
    with open(os.path.join(outdir, 'tb.cfg'), 'w') as f:
        f.write(''.join('%s=%s\n' % item for item in config.items()))

    # Expected records, may near every boundary the stand-in cannot predict
    for ring in range(2):
        with open(os.path.join(outdir, 'expected_ring%d.txt' % ring), 'w') as f:
            for run, start in enumerate(starts):
                stop = resets[run][0] if run < len(resets) else cycles
                index = 0
                while start + index * RECORD_PERIOD[ring] < stop + 2000:
                    made = start + index * RECORD_PERIOD[ring]
                    must = made < stop - 3000
                    if hold is not None and made > 100 + (RING_SIZE[ring] // RECORD_LENGTH[ring] - 3) * RECORD_PERIOD[ring] and made < hold + 3000:
                        must = False
                    if run < len(resets) and made > stop - 3000:
                        must = False
                    record = record_lines(ring, index, 0)
                    f.write('R %X %d %s\n' % (record[0] >> 64 & 0xFFFFFFFF, RECORD_LENGTH[ring],
                                              'must' if must else 'may'))
                    f.write(''.join('%032X\n' % line for line in record))
                    index += 1

    with open(os.path.join(outdir, 'expected_irq.txt'), 'w') as f:
        f.write('')
    with open(os.path.join(outdir, 'expected_diode.txt'), 'w') as f:
        f.write('until %d\n' % cycles)
    with open(os.path.join(outdir, 'expected_stats.txt'), 'w') as f:
        if variant == 'plain':
            f.write('spectra = %d\n' % valid_total)
        f.write('dropped_ring0 = 0\n' if hold is None else '')


if __name__ == '__main__':
    main()
