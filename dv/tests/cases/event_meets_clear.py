def scenario(p):
    p.size(10)
    p.seed(146)
    p.noise(rms=20)
    p.disable_rings()
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    # edge k rises in cycle 1000 + 3000k and is seen one cycle later; the
    # checker locks on edge 2, edge 6 is missing and a doubled edge follows edge 8
    edges = [1000 + k * period for k in range(12) if k != 6]
    doubled = 1000 + 8 * period + 1000
    for cycle in sorted(edges + [doubled]):
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16)
    p.write(140, 'IRQ_ENABLE', 0x70)

    # A clear in the cycle of the event leaves the bit set. Each line's access
    # comes one cycle after the line, in the edge's or the decision's cycle.
    p.write(1000 + 4 * period, 'IRQ_STATUS', 0x40)
    p.read(1000 + 4 * period + 50, 'IRQ_STATUS')
    p.write(1000 + 4 * period + 60, 'IRQ_STATUS', 0x40)
    p.read(1000 + 4 * period + 70, 'IRQ_STATUS')

    # the missing decision of edge 6 comes P+T after edge 5; STATS_CLEAR there,
    # combined with a START, keeps that cycle's missing edge
    p.write(1000 + 5 * period + 1 + period + 4 - 1, 'CONTROL', 0x101)
    p.read(1000 + 6 * period + 100, 'IRQ_STATUS')
    p.write(1000 + 6 * period + 110, 'IRQ_STATUS', 0x10)
    p.read(1000 + 6 * period + 120, 'IRQ_STATUS')

    p.write(doubled, 'IRQ_STATUS', 0x20)
    p.read(doubled + 50, 'IRQ_STATUS')
    p.write(doubled + 60, 'IRQ_STATUS', 0x70)
    p.read(doubled + 70, 'IRQ_STATUS')
    p.stop(1000 + 10 * period + 500)
    p.run(1000 + 11 * period + 1500)
    return p.build()
