def scenario(p):
    p.size(10)
    p.seed(164)
    p.noise(rms=20)
    p.fb_table(gain=90)
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    edges = [1000 + k * period for k in range(16)]
    for cycle in edges:
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.write(140, 'IRQ_ENABLE', 0x40)
    frame = p.frame_cycles

    # The first run ends 100 cycles before the pin of edges[9] rises, so that
    # edge comes while the last frames are still on their way to the SK unit
    # and finds the chain busy. It is skipped and edges[10] starts the run.
    # Every cycle here is fixed by the specification and checked exactly.
    first = edges[9] - 100 - 60 * frame
    p.start(first)
    p.at_spectrum(59, 40, 'stop')
    p.at_spectrum(59, 60, 'W', 'CONTROL', 0x2)
    p.at_spectrum(59, 80, 'R', 'STATUS')

    # START and START_PPS are refused while PPS_START_ARMED is set
    p.at_spectrum(59, 90, 'W', 'CONTROL', 0x1, error=True)
    p.at_spectrum(59, 100, 'W', 'CONTROL', 0x2, error=True)
    p.at_spectrum(59, 110, 'R', 'STATUS')
    p.read_pps(edges[9] + 300)
    p.read_pps(edges[10] + 300)
    p.at_spectrum(170, 40, 'stop', run=1)
    p.run(edges[10] + 180 * frame)
    return p.build()
