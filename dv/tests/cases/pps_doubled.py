def scenario(p):
    p.size(10)
    p.seed(125)
    p.noise(rms=20)
    p.disable_rings()
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    edges = [1000 + k * period for k in range(9)]
    # one doubled edge while the start waits, one mid-second while running, and
    # one that rises two cycles after the pin of a good edge has fallen
    doubled = [edges[2] + 2000, edges[3] + 1500, edges[4] + 6]
    for cycle in sorted(edges + doubled):
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, diode_enable=1, diode_period=3, diode_on=1)
    p.write(140, 'IRQ_ENABLE', 0x70)

    # armed after the lock, so the doubled edge comes first and must not start the run
    p.start_on_pps(edges[2] + 1000)
    p.read_pps(edges[2] + 2300)
    p.read_pps(edges[3] + 300)
    p.write(edges[3] + 400, 'IRQ_STATUS', 0x70)
    p.read_pps(edges[3] + 1800)
    p.read_pps(edges[4] + 300)
    p.write(edges[4] + 400, 'IRQ_STATUS', 0x20)
    p.at_spectrum(45, 40, 'stop')
    p.run(edges[6] + 1500)
    return p.build()
