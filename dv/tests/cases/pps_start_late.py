def scenario(p):
    p.size(10)
    p.seed(122)
    p.noise(rms=20)
    p.disable_rings()
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    edges = [1000 + k * period for k in range(9)]
    for cycle in edges:
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, diode_enable=1, diode_period=5, diode_on=2)
    p.write(140, 'IRQ_ENABLE', 0x40)

    # an APB line in cycle c has its access cycle in c+1, and an edge whose pin
    # rises in cycle T is seen in T+1, so these arm 3 cycles and 1 cycle before it
    p.start_on_pps(edges[3] - 3)
    p.read_pps(edges[3] + 300)
    p.at_spectrum(12, 40, 'stop')
    p.write(edges[4] + 200, 'IRQ_STATUS', 0x40)
    p.start_on_pps(edges[5] - 1)
    p.read_pps(edges[5] + 300)
    p.read_pps(edges[6] + 300)
    p.at_spectrum(30, 40, 'stop', run=1)
    p.run(edges[7] + 1500)
    return p.build()
