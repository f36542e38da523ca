def scenario(p):
    p.size(10)
    p.seed(128)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, sk_s2_shift=8, fb_enable=1, fb_time_sum=2,
                fb_shift=12)
    p.start(100)

    # one parameter group per commit, each armed 20 spectra ahead while running
    p.at_spectrum(80, 30, 'arm', 100, fft_shift=0x0AAAB)
    p.at_spectrum(380, 30, 'arm', 400, integ_length=128)
    p.at_spectrum(780, 30, 'arm', 800, sk_t_lo=5107, sk_t_hi=15473)
    p.at_spectrum(1300, 40, 'stop')
    p.run(100 + 1330 * p.frame_cycles)
    return p.build()
