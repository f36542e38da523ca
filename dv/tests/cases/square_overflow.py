def scenario(p):
    p.size(10)
    p.seed(103)
    p.square(amplitude=127, period_samples=64)
    p.fb_table(gain=3000)
    p.configure(0, integ_length=64, sk_m=16, fft_shift=0, stokes_shift=20,
                fb_enable=1, fb_channel_log2=6, fb_time_sum=2, fb_bits=1, fb_shift=12)
    p.start(100)
    p.at_spectrum(200, 40, 'stop')
    p.run(100 + 230 * p.frame_cycles)
    return p.build()
