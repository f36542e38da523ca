def scenario(p):
    p.size(10)
    p.seed(171)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)
    frame = p.frame_cycles

    # The STOP's first pin beat is the first beat of spectrum 41, and spectrum
    # 41 ends a filterbank record, which is the longest drain. The START lands
    # exactly at the drain bound of 3N/8 + 83 cycles after the STOP, where the
    # chain has just gone idle, so it must start at once.
    bound = 3 * frame + 83
    p.at_spectrum(40, frame - 2, 'stop')
    p.at_spectrum(40, frame - 2 + bound, 'W', 'CONTROL', 0x1)
    p.at_spectrum(30, 0, 'stop', run=1)
    p.run(100 + 90 * frame)
    return p.build()
