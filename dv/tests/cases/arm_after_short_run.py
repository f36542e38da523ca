def scenario(p):
    p.size(10)
    p.seed(161)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)

    # The run stops after spectrum 4, so only spectra 3 and 4 pass the PFB. The
    # ARM for spectrum 0 of the next run comes while spectrum 3 is still on its
    # way to the filterbank and is refused, so both leave with Stokes shift 17.
    p.at_spectrum(4, 20, 'stop')
    p.at_spectrum(5, 20, 'configure', stokes_shift=19)
    p.at_spectrum(5, 24, 'W', 'COMMIT_SPECTRUM_LO', 0)
    p.at_spectrum(5, 28, 'W', 'CONTROL', 0x8, error=True)
    p.at_spectrum(5, 32, 'R', 'STATUS')

    # Once START_LOADING is 0 the ARM is taken while the chain still drains,
    # and the next run begins with the armed set.
    p.poll('loaded', 5, 40, 'START_LOADING', every=2)
    p.after_poll('loaded', 4, 'W', 'CONTROL', 0x8)
    p.after_poll('loaded', 12, 'R', 'STATUS')
    p.start(100 + 40 * p.frame_cycles)
    p.at_spectrum(60, 40, 'stop', run=1)
    p.run(100 + 110 * p.frame_cycles)
    return p.build()
