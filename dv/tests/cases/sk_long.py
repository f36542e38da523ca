def scenario(p):
    p.size(10)
    p.seed(116)
    p.noise(rms=20)
    p.rfi(frequency=0.3, amplitude=60, start_cycle=20000, on_cycles=2000, period_cycles=30000)
    # M = 256 at its smallest safe s2_shift, with the thresholds that
    # kfs_model.sk_math.thresholds(0.01, 256) gives
    p.configure(0, integ_length=1024, sk_m=256, sk_s2_shift=12, sk_t_lo=7014, sk_t_hi=9981)
    p.start(100)
    p.at_spectrum(3 * 1024 + 256 + 300, 40, 'stop')
    p.run(100 + (3 * 1024 + 256 + 330) * p.frame_cycles)
    return p.build()
