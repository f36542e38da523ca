def scenario(p):
    p.size(10)
    p.seed(112)
    p.noise(rms=20)
    p.configure(0, integ_length=64, sk_m=16)
    p.start(100)
    # reset lands in the middle of spectrum 80 while samples keep arriving
    reset = 100 + 80 * p.frame_cycles + 50
    p.reset(reset, length=20)
    # after the reset the coefficients and rings are loaded again, which takes
    # about ten cycles per coefficient
    restart = reset + 12 * 2 * p.points
    p.configure(restart - 200, integ_length=64, sk_m=16)
    p.start(restart)
    p.at_spectrum(250, 40, 'stop', run=1)
    p.run(restart + 280 * p.frame_cycles)
    return p.build()
