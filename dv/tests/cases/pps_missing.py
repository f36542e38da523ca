def scenario(p):
    p.size(10)
    p.seed(124)
    p.noise(rms=20)
    p.disable_rings()
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    # edges move within the tolerance, and seconds of P+T and P-T cycles both
    # pass; three edges are missing while running, then the PPS is back in phase
    edges = [1000, 4002, 6998, 10002, 22006, 25002, 28000, 31003, 34000]
    for cycle in edges:
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16)
    p.write(140, 'IRQ_ENABLE', 0x70)

    p.start(8000)
    for k in range(3, 11):
        p.read_pps(1000 + k * period + 1000)
        p.write(1000 + k * period + 1100, 'IRQ_STATUS', 0x70)
    p.stop(1000 + 11 * period + 500)
    p.run(1000 + 11 * period + 500 + 30 * p.frame_cycles)
    return p.build()
