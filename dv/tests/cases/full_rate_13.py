def scenario(p):
    p.size(13)
    p.seed(137)
    p.noise(rms=20)
    p.fb_table(gain=60)
    p.axi_slave(ready_low_percent=40, max_latency=768)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_channel_log2=0, fb_time_sum=1,
                fb_bits=0, fb_shift=10)
    p.start(100)
    p.at_spectrum(220, 40, 'stop')
    p.run(100 + 250 * p.frame_cycles)
    return p.build()
