def scenario(p):
    p.size(10)
    p.seed(173)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    frame = p.frame_cycles
    m = p.log2_points - 3
    drain = 2 * frame + m + 3 * ((m - 1) // 2) + 52 + 15

    # A run of exactly four spectra, after the first accepted PPS edge so that
    # the header of its one filterbank record has a known time. Its spectrum 3
    # passes the FFT and the separation alone, with no stream valid to show it,
    # and the chain must still be busy until cycle p + D, with p the last pin
    # beat and d = 15 because that spectrum completes a record of one.
    begin = 8000
    p.start(begin)
    p.at_spectrum(3, 40, 'stop')

    # New Stokes shift and filterbank settings while the chain drains, then a
    # held START. The new run must be made with them, and spectrum 3 of the old
    # run with the old ones.
    p.at_spectrum(3, 60, 'W', 'STOKES_SHIFT', 18)
    p.at_spectrum(3, 70, 'W', 'FB_CONTROL', 0x000B0111)
    p.at_spectrum(3, 80, 'W', 'FB_TIME_SUM', 3)
    p.at_spectrum(3, 100, 'W', 'CONTROL', 0x1)
    p.at_spectrum(3, 110, 'R', 'FB_CONTROL')

    # STATUS through the drain, every second cycle up to past the start
    for offset in range(120, frame + drain + 8, 2):
        p.at_spectrum(3, offset, 'R', 'STATUS')

    p.at_spectrum(200, 40, 'stop', run=1)
    p.run(begin + 230 * frame)
    return p.build()
