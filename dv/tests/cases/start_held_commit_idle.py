def scenario(p):
    p.size(10)
    p.seed(166)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.write(10, 'IRQ_ENABLE', 0x04)
    frame = p.frame_cycles

    # A commit armed for spectrum 0 is taken at the start of a run that stops
    # in its PFB warm-up. Spectrum 3 never reaches the filterbank, so the commit
    # completes in the first cycle in which the chain is idle, nine cycles after
    # the last pin beat of this two-spectrum run. A START written before that
    # cycle is held and starts in the cycle after it, and COMMIT_DONE shows on
    # the irq pin, in IRQ_STATUS and in STATUS from the start pulse cycle on.
    p.arm(20, 0, stokes_shift=18, fb_time_sum=2)
    p.read(40, 'STATUS')
    p.start(100)
    p.at_spectrum(1, 20, 'stop')
    p.at_spectrum(1, 30, 'W', 'CONTROL', 0x1)
    p.at_spectrum(1, 50, 'R', 'STATUS')
    for offset in range(2 * frame, 10 * frame, 2):
        p.at_spectrum(0, offset, 'R', 'STATUS' if offset % 4 else 'IRQ_STATUS')
    p.at_spectrum(150, 40, 'stop', run=1)
    p.at_spectrum(160, 0, 'R', 'CONFIG_COUNT', run=1)
    p.run(100 + 320 * frame)
    return p.build()
