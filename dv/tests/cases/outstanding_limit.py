def scenario(p):
    p.size(10)
    p.seed(127)
    p.noise(rms=20)
    p.fb_table(gain=90)

    # Both rings issue a burst every 50 cycles on average, and every response
    # comes 1,350 to 1,450 cycles after its burst, so the DMA reaches its limit
    # of 32 outstanding bursts at the peaks while the bus still carries the load.
    p.axi_slave(ready_low_percent=40, min_latency=1350, max_latency=1450, expect_peak=32)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_channel_log2=1, fb_time_sum=1,
                fb_shift=10)
    p.start(100)
    p.at_spectrum(400, 40, 'stop')
    p.run(100 + 440 * p.frame_cycles)
    return p.build()
