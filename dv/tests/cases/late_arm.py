def scenario(p):
    p.size(10)
    p.seed(105)
    p.noise(rms=20)
    p.configure(0, integ_length=64, sk_m=16)
    p.start(100)
    # spectrum 40 has long begun, so the arm is refused and nothing changes
    p.at_spectrum(60, 30, 'arm', 40, sk_m=32, integ_length=128)
    p.at_spectrum(60, 80, 'R', 'STATUS', 0x100, 0x1E0)
    p.at_spectrum(60, 90, 'R', 'IRQ_STATUS', 0x008, 0x008)
    p.at_spectrum(200, 40, 'stop')
    p.run(100 + 230 * p.frame_cycles)
    return p.build()
