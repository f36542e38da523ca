def scenario(p):
    p.size(10)
    p.seed(145)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.write(10, 'IRQ_ENABLE', 0x0C)
    frame = p.frame_cycles

    # A STOP while stopped cancels a commit armed for the next run, and the
    # shadows take writes again at once.
    p.arm(20, 10, stokes_shift=20, sk_m=128)
    p.read(20, 'STATUS')
    p.stop(40)
    p.read(42, 'STATUS')
    p.configure(44, stokes_shift=17, sk_m=16)
    p.read(44, 'STOKES_SHIFT')
    p.read(44, 'SK_M')

    # A STOP one cycle before the ingress decides spectrum 40 cancels the
    # commit, and spectrum 40 still ends the run with the old parameters.
    p.start(100)
    p.at_spectrum(20, 10, 'arm', 40, stokes_shift=18, sk_m=32)
    p.at_spectrum(40, -1, 'stop')
    p.at_spectrum(40, 20, 'R', 'STATUS')
    p.at_spectrum(55, 10, 'R', 'CONFIG_COUNT')
    p.at_spectrum(55, 10, 'R', 'IRQ_STATUS')

    # A STOP in the cycle the ingress decides spectrum 40 meets the take, the
    # take wins and the commit completes with spectrum 40.
    second = 100 + 60 * frame
    p.start(second)
    p.at_spectrum(20, 10, 'arm', 40, stokes_shift=19, sk_m=64, run=1)
    p.at_spectrum(40, 0, 'stop', run=1)
    p.at_spectrum(55, 10, 'R', 'STATUS', run=1)
    p.at_spectrum(55, 10, 'R', 'CONFIG_COUNT', run=1)
    p.at_spectrum(55, 10, 'R', 'IRQ_STATUS', run=1)

    # the next start runs on the shadows, which every commit left at the armed values
    third = second + 60 * frame
    p.start(third)
    p.at_spectrum(100, 40, 'stop', run=2)
    p.run(third + 130 * frame)
    return p.build()
