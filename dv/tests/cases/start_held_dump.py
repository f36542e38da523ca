def scenario(p):
    p.size(10)
    p.seed(162)
    p.noise(rms=20)
    p.fb_table(gain=lambda index: 70 + index % 30)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=2, fb_channel_log2=1,
                fb_shift=12)
    p.write(10, 'IRQ_ENABLE', 0x04)
    p.start(100)
    frame = p.frame_cycles

    # Record 1 dumps from spectrum 147 to 207, so the stop at 170 ends it open
    # and it is dropped. The START four cycles later is held until the cycle
    # after p + D, and the new run must hold no stale data.
    p.at_spectrum(170, 60, 'stop')
    p.at_spectrum(170, 64, 'W', 'CONTROL', 0x1)
    p.at_spectrum(170, 100, 'R', 'STATUS')

    # an ARM while the START is held is taken in the new run
    p.at_spectrum(171, 40, 'arm', 30, stokes_shift=18, integ_length=128, sk_m=32, fb_time_sum=3)
    p.at_spectrum(171, 60, 'R', 'STATUS')
    p.at_spectrum(171, 80, 'R', 'COMMIT_SPECTRUM_LO')
    for offset in range(100, 300, 40):
        p.at_spectrum(171, offset, 'R', 'STATUS')
    # odd offsets, so that one read lands on the first idle cycle of this run
    for offset in range(301, 9 * frame, 2):
        p.at_spectrum(171, offset, 'R', 'STATUS')

    # Around the commit's completion in the new run, CONFIG_COUNT, STATUS and
    # IRQ_STATUS in turn, every second cycle. Spectrum 30 reaches the
    # filterbank input 310 + 14 cycles after its pins, and the commit completes
    # in the next cycle, which is the access cycle of one CONFIG_COUNT read.
    done = 30 * frame + 310 + 14 + 1
    for offset in range(done - 43, done + 60, 6):
        p.at_spectrum(0, offset, 'R', 'CONFIG_COUNT', run=1)
        p.at_spectrum(0, offset + 2, 'R', 'STATUS', run=1)
        p.at_spectrum(0, offset + 4, 'R', 'IRQ_STATUS', run=1)
    p.at_spectrum(60, 0, 'R', 'STATUS', run=1)
    p.at_spectrum(60, 0, 'R', 'IRQ_STATUS', run=1)
    p.at_spectrum(300, 40, 'stop', run=1)
    p.run(100 + 520 * frame)
    return p.build()
