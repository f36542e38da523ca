def scenario(p):
    p.size(10)
    p.seed(110)
    p.noise(rms=20)
    # the diode switches at spectrum 64, inside the first SK block of record 1 (base 67)
    p.configure(0, integ_length=64, sk_m=16, diode_enable=1, diode_period=128, diode_on=64,
                diode_settle=2)
    p.start(100)
    # a lane drop inside the first SK block of record 3's block 0 (base 195)
    p.drop_valid_in_spectrum('y', 197, 50, length=2)
    p.at_spectrum(400, 40, 'stop')
    p.run(100 + 430 * p.frame_cycles)
    return p.build()
