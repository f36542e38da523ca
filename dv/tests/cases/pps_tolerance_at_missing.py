def scenario(p):
    p.size(10)
    p.seed(153)
    p.noise(rms=20)
    p.fb_table(gain=90)
    period = 1150
    p.write(0, 'PPS_PERIOD', 0)
    p.write(0, 'PPS_TOLERANCE', 285)
    p.write(0, 'PPS_PERIOD', period)
    # the checker locks on e0 + 2300, the edge at e0 + 4600 is missing, and the
    # edge of a pin that rises in cycle T is seen in T+1
    e0 = 1000
    edges = [e0 + k * period for k in range(11) if k != 4]
    for edge in edges:
        p.pps(edge - 1)
    p.configure(100, integ_length=64, sk_m=16, stokes_shift=19, fb_enable=1, fb_channel_log2=2,
                fb_time_sum=4, fb_shift=12)
    p.write(140, 'IRQ_ENABLE', 0x70)

    p.start(e0 + 3600)
    p.read_pps(e0 + 4000)
    p.write(e0 + 4050, 'IRQ_STATUS', 0x70)

    # The tolerance is lowered with access cycle e0 + 4884, the cycle before the
    # missing decision at reference + P + 285. The new value acts from e0 + 4886,
    # so the old window decides, and the reference and the time base move to the
    # expected edge e0 + 4600 as for any missing edge.
    p.read_pps(e0 + 4700)
    p.write(e0 + 4883, 'PPS_TOLERANCE', 116)
    p.read_pps(e0 + 5000)
    p.read(e0 + 5030, 'IRQ_STATUS')
    p.write(e0 + 5050, 'IRQ_STATUS', 0x70)
    p.read_pps(e0 + 5800)
    p.read(e0 + 5830, 'IRQ_STATUS')
    p.read_pps(e0 + 7000)
    p.read_pps(e0 + 8100)
    p.read(e0 + 8130, 'IRQ_STATUS')
    p.stop(e0 + 8300)
    p.run(e0 + 8300 + 30 * p.frame_cycles)
    return p.build()
