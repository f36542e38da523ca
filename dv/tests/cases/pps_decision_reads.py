from kfs_model import control, regs

PERIOD = 1150
TOLERANCE = 100
LOW = 50
FIRST_EDGE = 1000

# Cycles within a second, from its reference
DOUBLED = PERIOD // 2
LOWER = PERIOD + LOW + 10  # past reference + P + LOW, before reference + P + TOLERANCE
RESTORE = PERIOD + 600

REGISTERS = ('PPS_COUNT', 'PPS_LATCH_SPECTRUM_LO', 'PPS_LATCH_SPECTRUM_HI', 'PPS_LATCH_OFFSET',
             'PPS_LATCH_COUNT')
KINDS = ('accepted', 'doubled', 'missing', 'lowered')

# Every register is read at every offset from 2 before to 3 after the decision
# of each kind. Back-to-back APB reads are two cycles apart, so one second
# reads one register at the even offsets or at the odd ones. Under a lowered
# tolerance the decision is in cycle a+2 of the write, whose access cycle and
# the cycle after it cannot hold a read, so offsets 0 to 3 are read there.
OFFSETS = {
    'even': (-2, 0, 2),
    'odd': (-1, 1, 3),
}
LOWERED_OFFSETS = {
    'even': (0, 2),
    'odd': (1, 3),
}


def seconds():
    """(kind, register, parity) of every locked second, the kinds interleaved."""
    out = []
    for register in REGISTERS:
        for parity in ('even', 'odd'):
            out += [(kind, register, parity) for kind in KINDS]
    return out


def scenario(p):
    p.size(10)
    p.seed(173)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.apb_on_time()
    p.write(0, 'PPS_PERIOD', 0)
    p.write(0, 'PPS_TOLERANCE', TOLERANCE)
    p.write(0, 'PPS_PERIOD', PERIOD)
    p.configure(100, integ_length=64, sk_m=16, stokes_shift=19, fb_enable=1, fb_channel_log2=2,
                fb_time_sum=4, fb_shift=12)

    # LOCK
    # The checker locks on the third edge, where PPS_COUNT is read too. The run
    # starts after it, so every later accepted edge latches a valid position.
    pins = [FIRST_EDGE + k * PERIOD for k in range(3)]
    accepted = [pins[2]]
    times = [(pins[2], 1, pins[2])]
    reads = [(pins[2] + offset, 'PPS_COUNT') for offset in OFFSETS['even']]
    table = ['%-8s %-21s %-4s decision %6d' % ('locking', 'PPS_COUNT', 'even', pins[2])]
    p.start(pins[2] + 700)
    reference = pins[2]
    count = 1

    # SECONDS
    # One decision of one kind per second, by the Checker and Time base rules.
    # A second with a doubled edge also accepts the edge at reference + P, and
    # a second that lowers the tolerance writes it back before the next edge.
    writes = []
    missing, doubled = [], []
    for kind, register, parity in seconds():
        offsets = OFFSETS[parity]
        expected = reference + PERIOD
        if kind == 'accepted':
            decision = expected
            pins.append(expected)
        elif kind == 'doubled':
            decision = reference + DOUBLED
            pins += [decision, expected]
        elif kind == 'missing':
            decision = reference + PERIOD + TOLERANCE
        else:
            access = reference + LOWER
            p.write(access - 1, 'PPS_TOLERANCE', LOW)
            p.write(reference + RESTORE - 1, 'PPS_TOLERANCE', TOLERANCE)
            writes += [(access, LOW), (reference + RESTORE, TOLERANCE)]
            decision = access + 2
            offsets = LOWERED_OFFSETS[parity]

        if kind == 'doubled':
            doubled.append(decision)
            accepted.append(expected)
            count += 1
            times.append((expected, count, expected))
        elif kind == 'accepted':
            accepted.append(decision)
            count += 1
            times.append((decision, count, decision))
        else:
            missing.append(decision)
            count += 1
            times.append((decision + 1, count, expected))
        reference = expected

        reads += [(decision + offset, register) for offset in offsets]
        table.append('%-8s %-21s %-4s decision %6d' % (kind, register, parity, decision))

    for cycle, register in reads:
        p.read_pps(cycle - 1, register)

    # TAIL
    # Steady edges to the end, with the stop and the drain between two of them.
    tail = [reference + k * PERIOD for k in range(1, 8)]
    pins += tail
    accepted += tail
    for cycle in tail:
        count += 1
        times.append((cycle, count, cycle))
    p.stop(tail[1] + 500)
    end = tail[-1] + 400
    assert tail[1] + 500 + 30 * p.frame_cycles < end
    p.run(end)
    for cycle in pins:
        p.pps(cycle - 1)

    # PLAN AGAINST THE MODEL
    # Every access must land in its planned cycle, and the model's checker must
    # give exactly the decisions and the time base worked out above.
    scheduled = control.schedule(sorted(p.timeline, key=lambda entry: entry[0]))
    landed = [(access, entry[3]) for access, entry in scheduled
              if entry[1] == 'W' and entry[2] == regs.REGISTERS['PPS_TOLERANCE']]
    assert landed[1:] == writes, 'a tolerance write leaves its planned cycle'
    addresses = {regs.REGISTERS[name]: name for name in REGISTERS}
    read = [(access, addresses[entry[2]]) for access, entry in scheduled
            if entry[1] == 'R' and entry[2] in addresses]
    assert read == sorted(reads), 'a read leaves its planned cycle'
    checker = control.build_checker(scheduled, sorted(cycle - 1 for cycle in pins), [], end)
    assert [cycle for cycle, _ in checker.accepted] == accepted, 'model: accepted edges'
    assert checker.missing == missing, 'model: missing edges'
    assert checker.doubled == doubled, 'model: doubled edges'
    assert checker.lock_changes[1:] == [(pins[2] + 1, True)], 'model: lock changes'
    assert checker.points[1:] == times, 'model: time base'
    print('\n'.join(table))
    print('%d reads, %d accepted, %d missing, %d doubled' % (
        len(reads), len(accepted), len(missing), len(doubled)))
    return p.build()
