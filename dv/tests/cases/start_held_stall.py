def scenario(p):
    p.size(10)
    p.seed(165)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)
    frame = p.frame_cycles

    # AWREADY and WREADY stay low across the whole drain, so the old run's last
    # records wait in the DMA while the START is held. The drain ends at the
    # filterbank, so the start still comes in the cycle after p + D. Records
    # near the stall may be dropped, and every other record must match.
    p.at_spectrum(200, 30, 'stop')
    p.at_spectrum(200, 40, 'W', 'CONTROL', 0x1)
    p.axi_stall(199, 0, 10 * frame)
    for offset in range(60, 300, 20):
        p.at_spectrum(200, offset, 'R', 'STATUS')
    for offset in range(128 + 300, 9 * frame, 2):
        p.at_spectrum(200, offset, 'R', 'STATUS')
    p.at_spectrum(260, 40, 'stop', run=1)
    p.run(100 + 490 * frame)
    return p.build()
