from kfs_model import control, regs

OLD = 1150
NEW = 1100
TOLERANCE = 100
FIRST_EDGE = 1000

# Cycles after each edge of the grid
IRQ_CLEAR = 200
PPS_READ = 300

# Each step writes PPS_PERIOD while the pin keeps a grid of edges one period
# apart. The write lands on grid edge k ('on', the edge in its access cycle),
# half a period after edge k-1 ('mid', with an edge there too) or one cycle
# before edge k ('before', the edge in the cycle after the access). A new grid
# starts at the write, and after a 'before' step its first point is the edge
# after the access, which is played once.
STEPS = (
    ('on', 3, OLD),
    ('on', 3, OLD),
    ('mid', 5, OLD),
    ('on', 3, NEW),
    ('on', 4, OLD),
    ('on', 2, OLD),
    ('on', 1, NEW),
    ('mid', 2, NEW),
    ('mid', 4, OLD),
    ('before', 4, OLD),
    ('before', 2, NEW),
    ('before', 3, OLD),
)
TAIL_EDGES = 8


def plan():
    """Edges, period writes and the Checker's verdicts for the steps. After a
    write the checker is unlocked, the first edge from the cycle after the
    access on is the reference, and the third edge is the first accepted. The
    edge in the access cycle is ignored. STATUS.PPS_LOCKED reads 1 from the
    cycle after the locking edge and 0 from the cycle after a write access."""
    base, period, base_is_edge = FIRST_EDGE, OLD, True
    locked = False
    edges, writes, accepted, locks, table = [], [], [], [], []
    reads = []
    for place, index, value in STEPS + (('tail', TAIL_EDGES, None),):
        grid = [base + k * period for k in range(index + 1)]
        first = 0 if base_is_edge else 1
        first_accepted = first + 2
        for k in range(first, index):
            edges.append(grid[k])
            if k >= first_accepted:
                accepted.append(grid[k])
                if not locked:
                    locks.append((grid[k] + 1, True))
                    locked = True
        reads += grid[:index]
        if place == 'tail':
            break

        if place == 'on':
            access = edge = grid[index]
        elif place == 'mid':
            access = edge = grid[index - 1] + period // 2
        else:
            access, edge = grid[index] - 1, grid[index]
        if edge == access:
            edges.append(edge)  # an edge after the access opens the next grid
        writes.append((access, value))
        if locked:
            locks.append((access + 1, False))

        # what a checker that judged the edge with the old settings would do
        if edge != access:
            old_rule = 'after the access'
        elif place == 'on' and (locked or index == first_accepted):
            old_rule = 'accepted'
        elif place == 'mid' and locked:
            old_rule = 'doubled'
        else:
            old_rule = 'no event'
        table.append('%-8s %-6s value, %-6s %-7s access %6d, edge %6d, old settings: %s' % (
            'locked' if locked else 'unlocked', 'same' if value == period else 'new', place,
            'k=%d,' % index, access, edge, old_rule))

        locked = False
        base, period, base_is_edge = edge, value, edge != access
    return edges, writes, accepted, locks, reads, table


def scenario(p):
    p.size(10)
    p.seed(161)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.apb_on_time()
    p.write(0, 'PPS_PERIOD', 0)
    p.write(0, 'PPS_TOLERANCE', TOLERANCE)
    p.write(0, 'PPS_PERIOD', OLD)
    p.configure(100, integ_length=64, sk_m=16, stokes_shift=19, fb_enable=1, fb_channel_log2=2,
                fb_time_sum=4, fb_shift=12)
    p.write(140, 'IRQ_ENABLE', 0x70)

    edges, writes, accepted, locks, reads, table = plan()
    assert len(set(edges)) == len(edges), 'an edge is played twice'

    # WRITES AND READS
    # The run starts after the first lock, so the headers carry the time base
    # through every step. IRQ_STATUS is cleared after every grid edge, so the
    # pin times each event of the next one.
    p.start(accepted[0] + 700)
    for access, value in writes:
        p.write(access - 1, 'PPS_PERIOD', value)
    for edge in reads:
        p.read(edge + IRQ_CLEAR, 'IRQ_STATUS')
        p.write(edge + IRQ_CLEAR, 'IRQ_STATUS', 0x70)
        p.read_pps(edge + PPS_READ)
    p.stop(accepted[-5] + 500)
    end = accepted[-1] + 400
    assert accepted[-5] + 500 + 30 * p.frame_cycles < end
    p.run(end)
    for edge in edges:
        p.pps(edge - 1)

    # PLAN AGAINST THE MODEL
    scheduled = control.schedule(sorted(p.timeline, key=lambda entry: entry[0]))
    landed = [(access, entry[3]) for access, entry in scheduled
              if entry[1] == 'W' and entry[2] == regs.REGISTERS['PPS_PERIOD']]
    assert landed[2:] == writes, 'a period write leaves its planned cycle'
    checker = control.build_checker(scheduled, sorted(edge - 1 for edge in edges), [], end)
    assert [cycle for cycle, _ in checker.accepted] == accepted, 'model: accepted edges'
    assert checker.missing == [], 'model: missing edges'
    assert checker.doubled == [], 'model: doubled edges'
    assert checker.lock_changes[1:] == locks, 'model: lock changes'
    times = [(cycle, count + 1, cycle) for count, cycle in enumerate(accepted)]
    assert checker.points[1:] == times, 'model: time base'
    print('\n'.join(table))
    print('%d period writes, %d edges, %d accepted' % (len(writes), len(edges), len(accepted)))
    return p.build()
