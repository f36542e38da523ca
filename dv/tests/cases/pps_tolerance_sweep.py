from kfs_model import control, regs

PERIOD = 1150
LOW = 116
HIGH = 285
OFFSETS = range(-3, 4)
FIRST_EDGE = 1000

# Cycles within a second, from its reference
STATUS_READ = 480
PPS_READ = 500
RESTORE = 560


def window(reference, before, after, acts, edge):
    """Decisions of one locked second by the Checker rules, for a tolerance that
    goes from before to after in cycle acts and at most one edge: (events, next
    reference), each event a (kind, cycle)."""
    # the window ends in the first cycle at or past reference + P + T, with the
    # T of that cycle
    if reference + PERIOD + before < acts:
        end = reference + PERIOD + before
    else:
        end = max(acts, reference + PERIOD + after)
    expected = reference + PERIOD
    if edge is None:
        return [('missing', end)], expected
    tolerance = before if edge < acts else after
    if end < edge or edge - reference > PERIOD + tolerance:
        # missing first, and the edge meets the moved reference
        assert edge - expected < PERIOD - tolerance
        return [('missing', end), ('doubled', edge)], expected
    if edge - reference < PERIOD - tolerance:
        return [('doubled', edge), ('missing', end)], expected
    return [('accepted', edge)], edge


def sweeps():
    """(label, old T, new T, where the write is placed, edge or None), each
    placed from the reference of its second. In every row the verdict or its
    cycle depends on the cycle from which the write acts."""
    out = []
    # no edge, the write around the old and the new window end, and an edge
    # outside the new window and inside the old one, the write placed from the edge
    out.append(('lowered, old end', HIGH, LOW, PERIOD + HIGH, None))
    out.append(('lowered, new end', HIGH, LOW, PERIOD + LOW, None))
    for edge in (PERIOD - HIGH, PERIOD - LOW - 1, PERIOD + LOW + 1, PERIOD + HIGH):
        out.append(('lowered, edge at %+d' % (edge - PERIOD), HIGH, LOW, edge, edge))

    # A raise acts on the window end only before the old end, so the rows with
    # an edge at the new P+T and one cycle past it have the write there.
    out.append(('raised, old end', LOW, HIGH, PERIOD + LOW, None))
    for edge in (PERIOD - HIGH, PERIOD - LOW - 1, PERIOD + LOW + 1):
        out.append(('raised, edge at %+d' % (edge - PERIOD), LOW, HIGH, edge, edge))
    for edge in (PERIOD + HIGH, PERIOD + HIGH + 1):
        out.append(('raised, edge at %+d, write at old end' % (edge - PERIOD), LOW, HIGH,
                    PERIOD + LOW, edge))

    # edges at P-T and P+T of the narrower window, with T moved by one cycle
    for before, after, name in ((LOW, LOW - 1, 'lowered'), (LOW - 1, LOW, 'raised')):
        for edge in (PERIOD - LOW, PERIOD + LOW):
            out.append(('%s by one, edge at %+d' % (name, edge - PERIOD), before, after, edge,
                        edge))
    return out


def scenario(p):
    p.size(10)
    p.seed(155)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.apb_on_time()
    p.write(0, 'PPS_PERIOD', 0)
    p.write(0, 'PPS_TOLERANCE', HIGH)
    p.write(0, 'PPS_PERIOD', PERIOD)
    p.configure(100, integ_length=64, sk_m=16, stokes_shift=19, fb_enable=1, fb_channel_log2=2,
                fb_time_sum=4, fb_shift=12)
    p.write(140, 'IRQ_ENABLE', 0x70)

    # LOCK
    # The checker locks on the third edge and the run starts after it, so the
    # headers carry the time base through every second of the sweep.
    pins = [FIRST_EDGE + k * PERIOD for k in range(4)]
    accepted = pins[2:]
    times = [(pins[2], 1, pins[2]), (pins[3], 2, pins[3])]
    p.start(pins[2] + 700)
    reference = pins[3]

    # SWEEP
    # One offset per second. The old tolerance is written back in the middle of
    # each second, far from any window, and IRQ_STATUS is read and cleared
    # there and between two decisions of one second, so the pin times the first
    # decision after every clear. An edge accepted before the expected one gets
    # a clear before the earlier window end too, where a checker that took the
    # write in another cycle would find the edge doubled and decide it missing.
    missing, doubled = [], []
    writes = []
    table = []
    count = 2
    for label, before, after, place, edge_place in sweeps():
        for offset in OFFSETS:
            p.read(reference + STATUS_READ, 'IRQ_STATUS')
            p.write(reference + STATUS_READ, 'IRQ_STATUS', 0x70)
            p.read_pps(reference + PPS_READ)
            p.write(reference + RESTORE - 1, 'PPS_TOLERANCE', before)
            writes.append((reference + RESTORE, before))

            access = reference + place + offset
            edge = None if edge_place is None else reference + edge_place
            p.write(access - 1, 'PPS_TOLERANCE', after)
            writes.append((access, after))
            if edge is not None:
                pins.append(edge)
            earlier = reference
            events, reference = window(earlier, before, after, access + 2, edge)
            decisions = [cycle for _, cycle in events]
            if decisions == [edge] and edge < earlier + PERIOD:
                decisions.append(earlier + PERIOD + min(before, after))
            if len(decisions) == 2 and decisions[1] - decisions[0] > 40:
                middle = (decisions[0] + decisions[1]) // 2
                assert abs(middle - access) > 8
                p.read(middle, 'IRQ_STATUS')
                p.write(middle, 'IRQ_STATUS', 0x70)
            for kind, cycle in events:
                if kind == 'missing':
                    missing.append(cycle)
                    count += 1
                    times.append((cycle + 1, count, reference))
                elif kind == 'doubled':
                    doubled.append(cycle)
                else:
                    accepted.append(cycle)
                    count += 1
                    times.append((cycle, count, cycle))
            table.append('%-36s write %+d: access %d, %s' % (
                label, offset, access, ', '.join('%s %d' % event for event in events)))
            last = max([cycle for _, cycle in events] + [access + 2])
            assert last + 8 < reference + STATUS_READ

    # TAIL
    # Steady edges to the end, with the stop and the drain between two of them.
    tail = [reference + k * PERIOD for k in range(1, 8)]
    pins += tail
    accepted += tail
    for cycle in tail:
        count += 1
        times.append((cycle, count, cycle))
    p.read(tail[0] + STATUS_READ, 'IRQ_STATUS')
    p.write(tail[0] + STATUS_READ, 'IRQ_STATUS', 0x70)
    p.read_pps(tail[0] + PPS_READ)
    p.stop(tail[1] + 500)
    end = tail[-1] + 400
    assert tail[1] + 500 + 30 * p.frame_cycles < end
    p.run(end)
    for cycle in pins:
        p.pps(cycle - 1)

    # PLAN AGAINST THE MODEL
    # Every write must land in its planned cycle, and the model's checker must
    # give exactly the decisions and the time base worked out above.
    scheduled = control.schedule(sorted(p.timeline, key=lambda entry: entry[0]))
    landed = [(access, entry[3]) for access, entry in scheduled
              if entry[1] == 'W' and entry[2] == regs.REGISTERS['PPS_TOLERANCE']]
    assert landed[1:] == writes, 'a tolerance write leaves its planned cycle'
    checker = control.build_checker(scheduled, sorted(cycle - 1 for cycle in pins), [], end)
    assert [cycle for cycle, _ in checker.accepted] == accepted, 'model: accepted edges'
    assert checker.missing == missing, 'model: missing edges'
    assert checker.doubled == doubled, 'model: doubled edges'
    assert checker.points[1:] == times, 'model: time base'
    print('\n'.join(table))
    print('%d seconds swept: %d accepted, %d missing, %d doubled' % (
        len(table), len(accepted), len(missing), len(doubled)))
    return p.build()
