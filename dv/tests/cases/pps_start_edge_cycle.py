def scenario(p):
    p.size(10)
    p.seed(148)
    p.noise(rms=20)
    p.fb_table(gain=90)
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    edges = [1000 + k * period for k in range(12)]
    for cycle in edges:
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=4, fb_shift=12)
    p.write(140, 'IRQ_ENABLE', 0x40)

    # An APB line in cycle c has its access in c+1, and the edge of a pin that
    # rises in cycle T is seen in T+1. START_PPS in the cycle of an accepted
    # edge is too early, so the run starts on the next edge.
    p.start_on_pps(edges[3])
    p.read_pps(edges[3] + 300)
    p.read_pps(edges[4] + 300)
    p.at_spectrum(20, 40, 'stop')

    # A STOP in the cycle of the edge that would start a waiting run wins.
    p.start_on_pps(edges[6] + 500)
    p.stop(edges[7])
    p.read_pps(edges[7] + 300)
    p.write(edges[7] + 400, 'IRQ_STATUS', 0x40)

    # the next waiting start takes the following edge
    p.start_on_pps(edges[8] + 500)
    p.read_pps(edges[9] + 300)
    p.at_spectrum(20, 40, 'stop', run=1)
    p.run(edges[11] + 1500)
    return p.build()
