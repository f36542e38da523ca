def scenario(p):
    p.size(10)
    p.seed(115)
    # full-scale input drives every Stokes I to its top, so the time sums reach their maximum
    p.square(amplitude=127, period_samples=2)
    p.noise(rms=40)
    p.fb_table(gain=lambda index: 1 + 37 * index, offset=lambda index: (index % 9) - 4)
    p.configure(0, integ_length=1024, sk_m=64, stokes_shift=0, fb_enable=1, fb_channel_log2=6,
                fb_time_sum=256, fb_bits=0, fb_shift=27)
    p.start(100)
    p.at_spectrum(3 + 2 * 256 + 5, 40, 'stop')
    p.run(100 + (3 + 2 * 256 + 30) * p.frame_cycles)
    return p.build()
