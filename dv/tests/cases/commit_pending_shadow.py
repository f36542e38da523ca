def scenario(p):
    p.size(10)
    p.seed(140)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=2, fb_shift=12)
    p.write(10, 'IRQ_ENABLE', 0x0C)
    p.start(100)

    # armed for spectrum 60, pending until spectrum 60 reaches the filterbank
    p.at_spectrum(40, 30, 'arm', 60, stokes_shift=18, integ_length=128, sk_m=32)
    p.at_spectrum(40, 30, 'W', 'SK_T_LO', 100, error=True)
    p.at_spectrum(41, 10, 'R', 'STATUS')
    p.at_spectrum(41, 10, 'R', 'SK_T_LO')

    # shadow writes while armed are refused and change nothing
    p.at_spectrum(45, 10, 'W', 'STOKES_SHIFT', 16, error=True)
    p.at_spectrum(45, 10, 'W', 'INTEG_LENGTH', 64, error=True)
    p.at_spectrum(45, 10, 'W', 'FB_TIME_SUM', 4, error=True)
    p.at_spectrum(45, 10, 'R', 'STOKES_SHIFT')
    p.at_spectrum(45, 10, 'R', 'INTEG_LENGTH')
    p.at_spectrum(45, 10, 'R', 'FB_TIME_SUM')
    p.at_spectrum(45, 10, 'W', 'COMMIT_SPECTRUM_LO', 52)
    p.at_spectrum(45, 10, 'R', 'COMMIT_SPECTRUM_LO')
    p.at_spectrum(45, 10, 'R', 'STATUS')

    # taken at spectrum 60 and still on its way through the chain
    p.at_spectrum(61, 10, 'W', 'SK_M', 64, error=True)
    p.at_spectrum(61, 10, 'R', 'SK_M')
    p.at_spectrum(61, 10, 'R', 'STATUS')

    # complete: shadows take writes again, and they wait for the next arm or start
    p.at_spectrum(70, 10, 'R', 'STATUS')
    p.at_spectrum(70, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(70, 10, 'W', 'STOKES_SHIFT', 17)
    p.at_spectrum(70, 10, 'R', 'STOKES_SHIFT')
    p.at_spectrum(70, 10, 'W', 'IRQ_STATUS', 0x04)
    p.at_spectrum(70, 10, 'R', 'IRQ_STATUS')

    p.at_spectrum(420, 40, 'stop')
    p.run(100 + 450 * p.frame_cycles)
    return p.build()
