def scenario(p):
    p.size(10)
    p.seed(153)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=8, fb_shift=12)
    p.start(100)

    # Every write below is refused, so the STATS_CLEAR it carries is dropped
    # and every counter ends with the counts of the whole run.
    p.at_spectrum(40, 30, 'W', 'CONTROL', 0x101, error=True)    # START while running
    p.at_spectrum(80, 30, 'W', 'CONTROL', 0x10C, error=True)    # two commands
    p.at_spectrum(120, 30, 'W', 'CONTROL', 0x105, error=True)   # two commands, one a STOP
    p.at_spectrum(140, 30, 'arm', 200, integ_length=128, sk_m=32)
    p.at_spectrum(150, 30, 'W', 'CONTROL', 0x108, error=True)   # ARM while a commit is pending
    p.at_spectrum(150, 40, 'R', 'STATUS')
    p.at_spectrum(300, 40, 'stop')
    p.run(100 + 330 * p.frame_cycles)
    return p.build()
