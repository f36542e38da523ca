def scenario(p):
    p.size(10)
    p.seed(123)
    p.noise(rms=20)
    p.disable_rings()
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    # the fifth edge is missing while the start waits
    edges = [1000 + k * period for k in range(9) if k != 4]
    for cycle in edges:
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, diode_enable=1, diode_period=4, diode_on=1)
    p.write(140, 'IRQ_ENABLE', 0x70)

    # the flywheel moves the expected edge over the gap, so the next good edge starts
    p.start_on_pps(11000)
    p.read_pps(12500)
    p.read_pps(14000)
    p.read_pps(16500)
    p.write(16600, 'IRQ_STATUS', 0x70)
    p.at_spectrum(30, 40, 'stop')
    p.run(1000 + 7 * period + 1500)
    return p.build()
