def scenario(p):
    p.size(10)
    p.seed(152)
    p.noise(rms=20)
    p.fb_table(gain=90)
    period = 1150
    p.write(0, 'PPS_PERIOD', 0)
    p.write(0, 'PPS_TOLERANCE', 285)
    p.write(0, 'PPS_PERIOD', period)
    # the checker locks on e0 + 2300, the edge at e0 + 4600 is missing, and the
    # edge of a pin that rises in cycle T is seen in T+1
    e0 = 1000
    edges = [e0 + k * period for k in range(16) if k != 4]
    for edge in edges:
        p.pps(edge - 1)
    p.configure(100, integ_length=64, sk_m=16, stokes_shift=19, fb_enable=1, fb_channel_log2=2,
                fb_time_sum=4, fb_shift=12)
    p.write(140, 'IRQ_ENABLE', 0x70)

    # records across the missing edge carry the time base in their headers
    p.start(e0 + 3600)
    p.read_pps(e0 + 3000)
    p.read_pps(e0 + 4000)
    p.write(e0 + 4050, 'IRQ_STATUS', 0x70)
    p.read_pps(e0 + 4700)
    p.read(e0 + 4740, 'IRQ_STATUS')

    # An APB line in cycle c has its access in c+1, so the lowered tolerance is
    # written 168 cycles after the expected edge, past reference + P + 116 and
    # before reference + P + 285. The missing edge is decided in the cycle the
    # new value acts, and the reference moves to the expected edge.
    p.write(e0 + 4767, 'PPS_TOLERANCE', 116)
    p.read_pps(e0 + 4800)
    p.read(e0 + 4830, 'IRQ_STATUS')
    p.read_pps(e0 + 5000)
    p.write(e0 + 5050, 'IRQ_STATUS', 0x70)
    p.read_pps(e0 + 5800)
    p.read(e0 + 5830, 'IRQ_STATUS')
    p.read_pps(e0 + 7000)
    p.stop(e0 + 7600)

    # a start on PPS takes the next accepted edge
    p.start_on_pps(e0 + 8200)
    p.read_pps(e0 + 8100)
    p.read_pps(e0 + 9300)
    p.read_pps(e0 + 11600)
    p.read_pps(e0 + 12700)
    p.read(e0 + 12730, 'IRQ_STATUS')
    p.stop(e0 + 12800)
    p.run(e0 + 12800 + 30 * p.frame_cycles)
    return p.build()
