from kfs_model import control, regs

PERIOD = 1150
TOLERANCE = 100
FIRST_EDGE = 1000
GAP = 500  # access to the first edge of the next step

# Cycles after each edge and after each write
IRQ_CLEAR = 200
PPS_READ = 300

# Each step builds a checker state on fresh edges and then lets the pin stay
# low, so a window ends with no edge at reference + P + T. PPS_PERIOD is
# written with its access cycle that end plus the offset. A locked checker has
# taken four edges, an unlocked one only its reference or one good edge after it.
# The unlocked steps cannot show where an unlocked reference ends, because the
# write clears the reference from cycle a+1 in any case. They check only that
# no missing edge is counted and that the checker locks again afterwards.
STEPS = (
    ('locked', 0),
    ('reference', 0),
    ('locked', -1),
    ('one good', 0),
    ('locked', 1),
    ('reference', -1),
    ('reference', 1),
    ('one good', -1),
    ('one good', 1),
)
EDGES = {'locked': 4, 'reference': 1, 'one good': 2}
TAIL_EDGES = 8

# STATUS reads around each locking edge, by access cycle less the edge cycle.
# Back-to-back reads are two cycles apart, so the locks take turns.
LOCK_READS = ((-1, 1), (0,))


def plan():
    """Edges, period writes and the Checker's verdicts for the steps. After a
    write the first edge is the reference and the third is the first accepted.
    A window that ends in the access cycle decides nothing, one that ends in
    the cycle before counts a missing edge only while locked, and one that ends
    after it meets an unlocked checker. STATUS.PPS_LOCKED reads 1 from the
    cycle after the locking edge and 0 from the cycle after a write access."""
    base = FIRST_EDGE
    edges, writes, accepted, missing, locks, table = [], [], [], [], [], []
    for state, offset in STEPS + (('tail', None),):
        count = TAIL_EDGES if state == 'tail' else EDGES[state]
        grid = [base + k * PERIOD for k in range(count)]
        edges += grid
        accepted += grid[2:]
        if count > 2:
            locks.append((grid[2] + 1, True))
        if state == 'tail':
            break

        end = grid[-1] + PERIOD + TOLERANCE
        access = end + offset
        writes.append((access, state, offset))
        if state == 'locked':
            locks.append((access + 1, False))
            if offset > 0:
                missing.append(end)
        table.append('%-9s write %+d: last edge %6d, window end %6d, access %6d, %s' % (
            state, offset, grid[-1], end, access,
            'missing %d' % end if state == 'locked' and offset > 0 else 'no event'))
        base = access + GAP
    return edges, writes, accepted, missing, locks, table


def scenario(p):
    p.size(10)
    p.seed(167)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.apb_on_time()
    p.write(0, 'PPS_PERIOD', 0)
    p.write(0, 'PPS_TOLERANCE', TOLERANCE)
    p.write(0, 'PPS_PERIOD', PERIOD)
    p.configure(100, integ_length=64, sk_m=16, stokes_shift=19, fb_enable=1, fb_channel_log2=2,
                fb_time_sum=4, fb_shift=12)
    p.write(140, 'IRQ_ENABLE', 0x70)

    edges, writes, accepted, missing, locks, table = plan()

    # WRITES AND READS
    # The run starts after the first lock, so the headers carry the time base
    # through every step. IRQ_STATUS is cleared after every edge and every
    # write, so a read after the write shows whether the window end raised
    # PPS_MISSING. STATUS is read two cycles before and two cycles after each
    # write access, which is as close as back-to-back APB transfers allow, and
    # in the cycles of LOCK_READS around each locking edge.
    locking = [cycle - 1 for cycle, locked in locks if locked]
    lock_reads = [(edge, offset) for number, edge in enumerate(locking)
                  for offset in LOCK_READS[number % len(LOCK_READS)]]
    p.start(accepted[0] + 700)
    for access, _, _ in writes:
        p.read(access - 3, 'STATUS')
        p.write(access - 1, 'PPS_PERIOD', PERIOD)
        p.read(access + 1, 'STATUS')
    for edge, offset in lock_reads:
        p.read(edge + offset - 1, 'STATUS')
    for cycle in edges + [access for access, _, _ in writes]:
        p.read(cycle + IRQ_CLEAR, 'IRQ_STATUS')
        p.write(cycle + IRQ_CLEAR, 'IRQ_STATUS', 0x70)
        p.read_pps(cycle + PPS_READ)
    p.stop(accepted[-5] + 500)
    end = accepted[-1] + 400
    assert accepted[-5] + 500 + 30 * p.frame_cycles < end
    p.run(end)
    for edge in edges:
        p.pps(edge - 1)

    # PLAN AGAINST THE MODEL
    # Every access must land in its planned cycle, and the model's checker must
    # give exactly the verdicts worked out above.
    scheduled = control.schedule(sorted(p.timeline, key=lambda entry: entry[0]))
    landed = [access for access, entry in scheduled
              if entry[1] == 'W' and entry[2] == regs.REGISTERS['PPS_PERIOD']]
    assert landed[2:] == [access for access, _, _ in writes], 'a period write leaves its cycle'
    reads = [access for access, entry in scheduled
             if entry[1] == 'R' and entry[2] == regs.REGISTERS['STATUS']]
    for access, _, _ in writes:
        assert access - 2 in reads and access + 2 in reads, 'STATUS reads around %d' % access
    for edge, offset in lock_reads:
        assert edge + offset in reads, 'STATUS read at %+d of the lock at %d' % (offset, edge)
    checker = control.build_checker(scheduled, sorted(edge - 1 for edge in edges), [], end)
    assert [cycle for cycle, _ in checker.accepted] == accepted, 'model: accepted edges'
    assert checker.missing == missing, 'model: missing edges'
    assert checker.doubled == [], 'model: doubled edges'
    assert checker.lock_changes[1:] == locks, 'model: lock changes'
    for access, state, _ in writes:
        assert checker.locked_at(access - 2) == (state == 'locked'), 'model: lock before write'
        assert not checker.locked_at(access + 2), 'model: lock after write'
    print('\n'.join(table))
    for edge, offset in lock_reads:
        assert checker.locked_at(edge + offset) == (offset > 0), 'model: lock at %d' % edge
    print('STATUS reads around locking edges: %s' % ', '.join(
        '%d%+d' % (edge, offset) for edge, offset in lock_reads))
    print('%d period writes, %d edges, %d accepted, %d missing' % (
        len(writes), len(edges), len(accepted), len(missing)))
    return p.build()
