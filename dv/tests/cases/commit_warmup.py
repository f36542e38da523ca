def scenario(p):
    p.size(10)
    p.seed(111)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=2, fb_shift=12)
    # armed while stopped at spectrum 1, a PFB warm-up spectrum that is never emitted
    p.arm(50, 1, fft_shift=0x0AAAB, stokes_shift=18, integ_length=128, sk_m=32,
          fb_time_sum=4)
    p.start(100)
    p.at_spectrum(300, 40, 'stop')
    p.run(100 + 330 * p.frame_cycles)
    return p.build()
