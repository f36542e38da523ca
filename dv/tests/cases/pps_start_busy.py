def scenario(p):
    p.size(10)
    p.seed(129)
    p.noise(rms=20)
    p.disable_rings()
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    edges = [1000 + k * period for k in range(8)]
    for cycle in edges:
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, diode_enable=1, diode_period=4, diode_on=2)
    p.write(140, 'IRQ_ENABLE', 0x40)

    # the first run ends about 100 cycles before an edge and is still draining
    # when it comes, so the edge is skipped and the one after starts the run
    p.start(edges[4] - 2800)
    p.at_spectrum(20, 40, 'stop')
    p.at_spectrum(20, 80, 'W', 'CONTROL', 0x2)
    p.read_pps(edges[4] + 300)
    p.read_pps(edges[5] + 300)
    p.at_spectrum(20, 40, 'stop', run=1)
    p.run(edges[7] + 1000)
    return p.build()
