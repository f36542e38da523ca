def scenario(p):
    p.size(10)
    p.seed(108)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=8, fb_shift=12)
    p.start(100)
    # record 1 dumps from spectrum 147 to 207, so a stop at 170 ends it open
    p.at_spectrum(170, 60, 'stop')
    p.start(100 + 190 * p.frame_cycles)
    p.at_spectrum(300, 40, 'stop', run=1)
    p.run(100 + 520 * p.frame_cycles)
    return p.build()
