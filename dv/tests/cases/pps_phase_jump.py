def scenario(p):
    p.size(10)
    p.seed(143)
    p.noise(rms=20)
    p.fb_table(gain=90)
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    # locked on the third edge, then the train jumps 1,300 cycles late for good
    jump = 1300
    edges = [1000 + k * period for k in range(6)]
    edges += [1000 + k * period + jump for k in range(6, 17)]
    for cycle in edges:
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, fb_enable=1, fb_channel_log2=2, fb_time_sum=4,
                fb_shift=12)
    p.write(140, 'IRQ_ENABLE', 0x70)
    p.start(8000)

    # the locked checker keeps its phase: every jumped edge is doubled and every
    # expected one missing, while PPS_LOCKED stays set and the time base flywheels
    for k in range(5, 11):
        p.read_pps(1000 + k * period + 700)
        p.write(1000 + k * period + 800, 'IRQ_STATUS', 0x70)

    # the period write unlocks it, and the third edge after it is accepted
    p.write(1000 + 11 * period + 2000, 'PPS_PERIOD', period)
    for k in range(12, 17):
        p.read_pps(1000 + k * period + jump + 700)
        p.write(1000 + k * period + jump + 800, 'IRQ_STATUS', 0x70)
    p.stop(1000 + 16 * period + jump + 1500)
    p.run(1000 + 16 * period + jump + 1500 + 30 * p.frame_cycles)
    return p.build()
