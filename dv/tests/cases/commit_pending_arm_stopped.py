def scenario(p):
    p.size(10)
    p.seed(142)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=2, fb_shift=12)
    p.write(10, 'IRQ_ENABLE', 0x0C)

    # armed while stopped for spectrum 30 of the next run
    p.arm(20, 30, stokes_shift=18, integ_length=128, sk_m=32)
    p.read(20, 'STATUS')

    # a second arm while stopped is refused and does not replace the first
    p.arm(60, 10, error=True, stokes_shift=19, integ_length=256, sk_m=64)
    p.read(60, 'STATUS')
    p.read(60, 'STOKES_SHIFT')
    p.read(60, 'INTEG_LENGTH')
    p.read(60, 'SK_M')
    p.read(60, 'COMMIT_SPECTRUM_LO')

    p.start(200)
    p.at_spectrum(20, 10, 'R', 'STATUS')
    p.at_spectrum(50, 10, 'R', 'STATUS')
    p.at_spectrum(50, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(300, 40, 'stop')
    p.at_spectrum(320, 0, 'R', 'CONFIG_COUNT')

    # an arm at spectrum 0 is taken at the next start, and the count rises by one only
    second = 200 + 330 * p.frame_cycles
    p.write(second - 150, 'IRQ_STATUS', 0x04)
    p.arm(second - 100, 0, stokes_shift=17, integ_length=64, sk_m=16)
    p.start(second)
    p.at_spectrum(10, 0, 'R', 'STATUS', run=1)
    p.at_spectrum(10, 0, 'R', 'IRQ_STATUS', run=1)
    p.at_spectrum(200, 40, 'stop', run=1)
    p.at_spectrum(220, 0, 'R', 'CONFIG_COUNT', run=1)
    p.run(second + 230 * p.frame_cycles)
    return p.build()
