def scenario(p):
    p.size(10)
    p.seed(163)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)
    frame = p.frame_cycles

    p.at_spectrum(150, 10, 'stop')
    p.at_spectrum(150, 20, 'W', 'CONTROL', 0x1)
    p.at_spectrum(150, 40, 'R', 'STATUS')

    # A STOP while the START is held is never refused and cancels it, so STATUS
    # bits 0 to 2 clear. A run started anyway would carry a config count of its
    # own and fail every record after it.
    p.at_spectrum(151, 40, 'stop')
    p.at_spectrum(151, 44, 'R', 'STATUS')
    p.at_spectrum(151, 48, 'R', 'STATUS', 0, 0x7)

    # Held again while the chain still drains. The cancel does not shorten the
    # drain, so the start still comes in the cycle after p + D.
    p.at_spectrum(151, 120, 'W', 'CONTROL', 0x1)
    for offset in range(140, 300, 20):
        p.at_spectrum(151, offset, 'R', 'STATUS')
    for offset in range(300, 9 * frame, 2):
        p.at_spectrum(151, offset, 'R', 'STATUS')
    p.at_spectrum(200, 40, 'stop', run=1)
    p.run(100 + 380 * frame)
    return p.build()
