def scenario(p):
    p.size(10)
    p.seed(154)
    p.noise(rms=20)
    p.disable_rings()
    period = 1150
    p.write(0, 'PPS_PERIOD', 0)
    p.write(0, 'PPS_TOLERANCE', 285)
    p.write(0, 'PPS_PERIOD', period)
    # the checker locks on e0 + 2300 and the edge at e0 + 4600 is missing
    e0 = 1000
    edges = [e0 + k * period for k in range(12) if k != 4]
    # a stray edge in the cycle the lowered tolerance acts, past its window
    edges.append(e0 + 4770)
    for edge in sorted(edges):
        p.pps(edge - 1)
    p.configure(100, integ_length=64, sk_m=16)
    p.write(140, 'IRQ_ENABLE', 0x70)

    p.start(e0 + 3600)
    p.read_pps(e0 + 4000)
    p.write(e0 + 4050, 'IRQ_STATUS', 0x70)

    # The missing decision comes first, so the stray edge is measured against
    # the moved reference and is doubled, and the later edges are accepted.
    p.write(e0 + 4767, 'PPS_TOLERANCE', 116)
    p.read_pps(e0 + 4800)
    p.read(e0 + 4830, 'IRQ_STATUS')
    p.write(e0 + 4850, 'IRQ_STATUS', 0x70)
    p.read_pps(e0 + 5800)
    p.read(e0 + 5830, 'IRQ_STATUS')
    p.read_pps(e0 + 8100)
    p.stop(e0 + 8300)
    p.run(e0 + 11000)
    return p.build()
