def scenario(p):
    p.size(10)
    p.seed(127)
    p.noise(rms=20)
    p.disable_rings()
    p.configure(0, integ_length=64, sk_m=16, diode_enable=1, diode_period=10, diode_on=4,
                diode_settle=2)
    p.start(100)
    # commits reload the schedule from their own spectrum, then turn the diode off
    p.at_spectrum(30, 20, 'arm', 37, diode_period=7, diode_on=3)
    p.at_spectrum(80, 20, 'arm', 91, diode_enable=0)
    p.at_spectrum(110, 40, 'stop')
    # a diode always on rises at spectrum 0 and falls after the last spectrum
    p.configure(100 + 150 * p.frame_cycles, diode_enable=1, diode_period=5, diode_on=5)
    p.start(100 + 160 * p.frame_cycles)
    p.at_spectrum(20, 40, 'stop', run=1)
    p.run(100 + 220 * p.frame_cycles)
    return p.build()
