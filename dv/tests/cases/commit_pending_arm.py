def scenario(p):
    p.size(10)
    p.seed(141)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=2, fb_shift=12)
    p.write(10, 'IRQ_ENABLE', 0x0C)
    p.start(100)

    p.at_spectrum(40, 30, 'arm', 60, stokes_shift=18, integ_length=128, sk_m=32)

    # a second arm while the first is armed is refused with its shadow writes,
    # and the commit spectrum written for it does not move the pending commit
    p.at_spectrum(45, 10, 'arm', 50, error=True, stokes_shift=19, integ_length=256)
    p.at_spectrum(45, 10, 'R', 'STATUS')
    p.at_spectrum(45, 10, 'R', 'STOKES_SHIFT')
    p.at_spectrum(45, 10, 'R', 'INTEG_LENGTH')
    p.at_spectrum(45, 10, 'R', 'COMMIT_SPECTRUM_LO')
    p.at_spectrum(45, 10, 'R', 'IRQ_STATUS')

    # and again once the commit is taken but not complete
    p.at_spectrum(61, 10, 'arm', 90, error=True, sk_m=64)
    p.at_spectrum(61, 10, 'R', 'STATUS')
    p.at_spectrum(61, 10, 'R', 'SK_M')

    # after completion an arm is accepted
    p.at_spectrum(80, 10, 'R', 'STATUS')
    p.at_spectrum(80, 20, 'arm', 100, stokes_shift=17, integ_length=64, sk_m=16)
    p.at_spectrum(81, 10, 'R', 'STATUS')

    p.at_spectrum(420, 40, 'stop')
    p.run(100 + 450 * p.frame_cycles)
    return p.build()
