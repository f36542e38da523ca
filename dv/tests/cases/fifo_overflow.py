def scenario(p):
    p.size(10)
    p.seed(126)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=200)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=64, fb_shift=18)
    p.start(100)

    # Ring 0 record 2 dumps from spectrum 210 to 270 at 36 words per block, so
    # 2,560 cycles without AWREADY and WREADY overflow its 64-word FIFO. Record
    # 3 and later must arrive intact, record 3 with a drop count of one.
    p.axi_stall(230, 0, 20 * p.frame_cycles)
    p.at_spectrum(420, 40, 'stop')
    p.run(100 + 450 * p.frame_cycles)
    return p.build()
