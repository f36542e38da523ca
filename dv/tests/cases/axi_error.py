def scenario(p):
    p.size(10)
    p.seed(107)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(error_burst=200)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_channel_log2=0, fb_time_sum=2,
                fb_shift=10)
    p.start(100)
    p.at_spectrum(600, 40, 'stop')
    p.run(100 + 630 * p.frame_cycles)
    return p.build()
