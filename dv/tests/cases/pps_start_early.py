def scenario(p):
    p.size(10)
    p.seed(121)
    p.noise(rms=20)
    p.disable_rings()
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    edges = [1000 + k * period for k in range(8)]
    for cycle in edges:
        p.pps(cycle)
    # a short diode period puts a pin change two cycles after many spectrum starts
    p.configure(100, integ_length=64, sk_m=16, diode_enable=1, diode_period=6, diode_on=2,
                diode_settle=1)
    p.write(140, 'IRQ_ENABLE', 0x70)

    # armed before the checker has locked, so the first accepted edge (the third) starts
    p.start_on_pps(2000)
    p.read_pps(4500)
    p.read_pps(edges[2] + 400)
    p.write(edges[2] + 500, 'IRQ_STATUS', 0x70)
    p.read_pps(edges[3] + 400)
    p.at_spectrum(40, 40, 'stop')
    # the edge after the stop latches without a run
    p.read_pps(edges[4] + 400)
    p.write(edges[4] + 500, 'IRQ_STATUS', 0x40)
    p.run(edges[5] + 1500)
    return p.build()
