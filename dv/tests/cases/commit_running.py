def scenario(p):
    p.size(10)
    p.seed(104)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, sk_s2_shift=8, sk_t_lo=5107, sk_t_hi=15473,
                fb_enable=1, fb_channel_log2=1, fb_time_sum=3, fb_shift=12)
    p.start(100)
    # shift schedule, Stokes shift, L, M, s2_shift and thresholds change at an armed spectrum
    p.at_spectrum(230, 30, 'arm', 250, fft_shift=0x0AAAB, stokes_shift=18, integ_length=256,
                  sk_m=64, sk_s2_shift=10, sk_t_lo=6190, sk_t_hi=12181, fb_time_sum=5)
    # the second commit lands inside a ring 0 dump of the new set and aborts it
    p.at_spectrum(880, 30, 'arm', 900, integ_length=64, sk_m=16, sk_s2_shift=8,
                  sk_t_lo=0, sk_t_hi=65535, stokes_shift=17)
    p.at_spectrum(1100, 40, 'stop')
    p.run(100 + 1130 * p.frame_cycles)
    return p.build()
