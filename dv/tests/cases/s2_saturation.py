def scenario(p):
    p.size(10)
    p.seed(123)
    p.noise(rms=19)
    p.tone(frequency=0.21, amplitude=6)

    # s2_shift 1 is far below the safe 12 for M = 256, so more than half of the channels
    # saturate S2 and are flagged even with open thresholds
    p.configure(0, integ_length=256, sk_m=256, sk_s2_shift=1, stokes_shift=16)
    p.start(100)
    p.at_spectrum(1020, 40, 'stop')
    p.run(100 + 1050 * p.frame_cycles)
    return p.build()
