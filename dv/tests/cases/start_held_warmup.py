def scenario(p):
    p.size(10)
    p.seed(174)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    frame = p.frame_cycles

    # Runs of three and then two spectra send nothing past the PFB, so the
    # chain is first idle nine cycles after the last pin beat p of each. A START
    # held in that drain begins in cycle p + 10. STATUS is read every second
    # cycle from the START to past the start, on one parity after the first
    # run and the other after the second, so INGRESS_RUNNING must fall and
    # START_PENDING clear exactly on time.
    begin = 8000
    p.start(begin)
    p.at_spectrum(2, 40, 'stop')
    p.at_spectrum(2, 50, 'W', 'CONTROL', 0x1)
    for offset in range(52, frame + 16, 2):
        p.at_spectrum(2, offset, 'R', 'STATUS')

    p.at_spectrum(1, 20, 'stop', run=1)
    p.at_spectrum(1, 30, 'W', 'CONTROL', 0x1, run=1)
    for offset in range(33, frame + 16, 2):
        p.at_spectrum(1, offset, 'R', 'STATUS', run=1)

    p.at_spectrum(150, 40, 'stop', run=2)
    p.run(begin + 160 * frame)
    return p.build()
