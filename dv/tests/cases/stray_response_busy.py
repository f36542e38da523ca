def scenario(p):
    p.size(10)
    p.seed(156)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=400)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=16)
    p.write(0, 'IRQ_ENABLE', 0x183)
    p.start(100)

    # Ring 1 has a record on the bus nearly all the time, so the first stray
    # meets its bursts in flight and halts the block. The later strays, two with
    # AWREADY high in their own cycle, meet the halted block and count nothing.
    for spectrum, aw in ((100, False), (170, True), (235, True), (300, False)):
        p.axi_stray(spectrum, 30, aw=aw)
        p.at_spectrum(spectrum + 14, 0, 'R', 'IRQ_STATUS')
        p.at_spectrum(spectrum + 14, 0, 'W', 'IRQ_STATUS', 0x183)
    p.at_spectrum(340, 40, 'stop')
    p.run(100 + 370 * p.frame_cycles)
    return p.build()
