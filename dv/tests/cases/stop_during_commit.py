def scenario(p):
    p.size(10)
    p.seed(112)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=3, fb_shift=12)
    p.start(100)
    p.at_spectrum(200, 30, 'arm', 220, fft_shift=0x0AAAB, stokes_shift=18, integ_length=128,
                  sk_m=32, fb_time_sum=5)
    # the stop lands while spectrum 220 is inside the FFT, so the taken commit must complete
    p.at_spectrum(221, 20, 'stop')
    p.start(100 + 240 * p.frame_cycles)
    p.at_spectrum(200, 40, 'stop', run=1)
    p.run(100 + 470 * p.frame_cycles)
    return p.build()
