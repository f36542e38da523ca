def scenario(p):
    p.size(13)
    p.seed(131)
    p.noise(rms=20)
    p.fb_table(gain=93)
    p.configure(0, integ_length=64, sk_m=16, sk_s2_shift=8, sk_t_lo=5107, sk_t_hi=15473,
                fb_enable=1, fb_channel_log2=2, fb_time_sum=4, fb_bits=0, fb_shift=12)
    p.start(100)

    # two ring 0 records and 54 ring 1 records before the stop
    p.at_spectrum(220, 40, 'stop')
    p.run(100 + 250 * p.frame_cycles)
    return p.build()
