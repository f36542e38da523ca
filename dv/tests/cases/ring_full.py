def scenario(p):
    p.size(10)
    p.seed(106)
    p.noise(rms=20)
    # two ring 0 records fit, the host frees the ring after several integrations
    p.ring(0, size=0x6000, tail_policy='hold_until_cycle 120000')
    p.configure(0, integ_length=64, sk_m=16)
    p.start(100)
    p.at_spectrum(1500, 40, 'stop')
    p.run(100 + 1530 * p.frame_cycles)
    return p.build()
