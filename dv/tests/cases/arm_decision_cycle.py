def scenario(p):
    p.size(10)
    p.seed(144)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.write(10, 'IRQ_ENABLE', 0x0C)
    p.start(100)
    frame = p.frame_cycles

    # The arm writes the Stokes shift, both halves of the commit spectrum and
    # CONTROL, one access every two cycles, so the ARM access is 7 cycles after
    # the line. An ARM one cycle before the ingress decides spectrum 50 is taken
    # on spectrum 50.
    p.at_spectrum(50, -7, 'arm', 50, stokes_shift=18)
    p.at_spectrum(49, 60, 'R', 'STATUS')

    # An ARM in the cycle the ingress decides spectrum 150 is late.
    p.at_spectrum(150, -6, 'arm', 150, stokes_shift=17)
    p.at_spectrum(151, 10, 'R', 'STATUS')
    p.at_spectrum(151, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(151, 20, 'W', 'IRQ_STATUS', 0x08)
    p.at_spectrum(151, 20, 'R', 'IRQ_STATUS')

    # an accepted ARM clears STATUS.LATE_ARM
    p.at_spectrum(160, 10, 'arm', 200, stokes_shift=17)
    p.at_spectrum(161, 10, 'R', 'STATUS')
    p.at_spectrum(260, 40, 'stop')
    p.run(100 + 290 * frame)
    return p.build()
