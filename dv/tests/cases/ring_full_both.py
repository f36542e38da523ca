def scenario(p):
    p.size(10)
    p.seed(125)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=100)

    # Two ring 0 records and six ring 1 records fit. Ring 0 records begin near
    # spectrum 82 + 64 r and ring 1 records near 130 + 128 j, so the host frees
    # both rings at spectrum 1202, in a stretch where no record begins, and the
    # first record admitted on each ring carries an exact drop count.
    p.ring(0, size=0x5000, tail_policy='hold_until_cycle %d' % (100 + 1202 * p.frame_cycles))
    p.ring(1, size=0x1000)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=128, fb_shift=19)
    p.start(100)
    p.at_spectrum(1420, 40, 'stop')
    p.run(100 + 1450 * p.frame_cycles)
    return p.build()
