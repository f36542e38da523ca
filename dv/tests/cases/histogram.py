def scenario(p):
    p.size(10)
    p.seed(114)
    p.noise(rms=12)
    p.tone(frequency=0.1, amplitude=30, pols='x')
    p.constant(-3, pols='y')
    p.configure(0, integ_length=64, sk_m=16)
    p.start(100)
    # zero-filled beats inside the program are not sampled
    p.drop_valid_in_spectrum('x', 12, 7, length=5)
    p.histogram(100 + 10 * p.frame_cycles + 3, 4000, 100 + 60 * p.frame_cycles)
    p.at_spectrum(50, 40, 'stop')
    p.run(100 + 90 * p.frame_cycles + 512 * 12)
    return p.build()
