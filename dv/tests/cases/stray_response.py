def scenario(p):
    p.size(10)
    p.seed(152)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=200)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=16, fb_shift=14)
    p.write(0, 'IRQ_ENABLE', 0x180)
    p.start(100)

    # Ring 0 record r (first spectrum 3 + 64 r) dumps from about spectrum
    # 67 + 64 r to 131 + 64 r, so each stray falls in the middle of the dump of
    # record 1 or 3, and that record is discarded.
    # The second stray has AWREADY high in its own cycle.
    p.axi_stray(178, 0)
    p.axi_stray(306, 0, aw=True)
    p.at_spectrum(200, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(200, 0, 'W', 'IRQ_STATUS', 0x180)
    p.at_spectrum(200, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(420, 40, 'stop')
    p.run(100 + 450 * p.frame_cycles)
    return p.build()
