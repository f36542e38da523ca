def scenario(p):
    p.size(10)
    p.seed(161)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)
    frame = p.frame_cycles

    # The run ends after spectrum 200, between two ring 0 dumps, and the START
    # ten cycles after the STOP is held while the chain drains. Its start pulse
    # comes in the cycle after p + D, and every record, STATUS read and PSLVERR
    # is checked exactly.
    p.at_spectrum(200, 30, 'stop')
    p.at_spectrum(200, 40, 'W', 'CONTROL', 0x1)
    p.at_spectrum(200, 60, 'R', 'STATUS')

    # a START or START_PPS while one is held is refused
    p.at_spectrum(201, 20, 'W', 'CONTROL', 0x1, error=True)
    p.at_spectrum(201, 30, 'W', 'CONTROL', 0x2, error=True)
    p.at_spectrum(201, 40, 'W', 'CONTROL', 0x101, error=True)
    p.at_spectrum(201, 60, 'R', 'STATUS')

    # STATUS through the drain, every second cycle, so CHAIN_BUSY must read 1 up
    # to the cycle before the idle cycle and RUN_ACTIVE must rise with the start
    for offset in range(100, 300, 20):
        p.at_spectrum(201, offset, 'R', 'STATUS')
    for offset in range(300, 9 * frame, 2):
        p.at_spectrum(201, offset, 'R', 'STATUS')

    # the new run, placed from its own start
    p.at_spectrum(40, 0, 'R', 'STATUS', run=1)
    p.at_spectrum(260, 40, 'stop', run=1)
    p.run(100 + 490 * frame)
    return p.build()
