def scenario(p):
    p.size(10)
    p.seed(126)
    p.noise(rms=20)
    p.fb_table(gain=90)
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    # one missing and one doubled edge while records are made
    edges = [1000 + k * period for k in range(14) if k != 6]
    for cycle in sorted(edges + [1000 + 8 * period + 1200]):
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, stokes_shift=19, fb_enable=1, fb_channel_log2=2,
                fb_time_sum=4, fb_shift=12)
    # ring 1 interrupts by count and ring 0 by timeout, and frequent clears
    # let every request show as a rise of the pin
    p.write(120, 'RING0_IRQ_COUNT', 5)
    p.write(120, 'RING0_IRQ_TIMEOUT', 8000)
    p.write(120, 'RING1_IRQ_COUNT', 3)
    p.write(140, 'IRQ_ENABLE', 0x03)

    p.start_on_pps(3000)
    for k in range(3, 13):
        p.read_pps(1000 + k * period + 700)
        for j in range(4):
            p.write(1000 + k * period + 1000 + 500 * j, 'IRQ_STATUS', 0x03)
    p.at_spectrum(260, 40, 'stop')
    p.run(1000 + 13 * period + 2000)
    return p.build()
