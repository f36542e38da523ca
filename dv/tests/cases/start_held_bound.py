def scenario(p):
    p.size(10)
    p.seed(172)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)
    frame = p.frame_cycles
    m = p.log2_points - 3
    bound = 3 * frame + m + 3 * ((m - 1) // 2) + 67

    # Both runs stop at the longest drain: pin beat a+1 is the first beat of
    # the last spectrum, and that spectrum completes a filterbank record. The
    # chain must first be idle exactly B cycles after the STOP access a, so the
    # held START begins in cycle a+B+1. STATUS is read every second cycle
    # around a+B, on odd offsets after the first STOP and even ones after the
    # second, so that a drain one cycle shorter or longer fails a read.
    stop = frame - 2
    p.at_spectrum(40, stop, 'stop')
    p.at_spectrum(40, stop + 10, 'W', 'CONTROL', 0x1)
    for offset in range(bound - 41, bound + 4, 2):
        p.at_spectrum(40, stop + offset, 'R', 'STATUS')

    p.at_spectrum(60, stop, 'stop', run=1)
    p.at_spectrum(60, stop + 10, 'W', 'CONTROL', 0x1, run=1)
    for offset in range(bound - 40, bound + 5, 2):
        p.at_spectrum(60, stop + offset, 'R', 'STATUS', run=1)

    p.at_spectrum(50, 40, 'stop', run=2)
    p.run(100 + 170 * frame)
    return p.build()
