def scenario(p):
    p.size(10)
    p.seed(163)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)
    p.at_spectrum(2, 0, 'R', 'STATUS')

    # Reset in spectrum 2, with START_LOADING set, clears the flag, so STATUS
    # reads 0 after it and an ARM while stopped is taken by the next start
    reset = 100 + 2 * p.frame_cycles + 60
    p.reset(reset, length=20)
    p.read(reset + 28, 'STATUS')

    # after the reset the coefficients and rings are loaded again
    restart = reset + 32 * p.points
    p.configure(restart - 300, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1,
                fb_shift=12)
    p.arm(restart - 200, 20, stokes_shift=19)
    p.read(restart - 100, 'STATUS')
    p.start(restart)
    p.poll('loaded', 0, 40, 'START_LOADING', every=32, run=1)
    p.after_poll('loaded', 4, 'R', 'STATUS')
    p.at_spectrum(80, 40, 'stop', run=1)
    p.run(restart + 100 * p.frame_cycles)
    return p.build()
