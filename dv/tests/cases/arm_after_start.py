def scenario(p):
    p.size(10)
    p.seed(160)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.start(100)

    # The new Stokes shift is written 40 cycles into the run and kept in its
    # shadow, but the ARM that follows is refused, because spectrum 3 has not
    # brought the start's parameter set to the filterbank yet. Nothing is
    # armed and LATE_ARM stays clear.
    p.at_spectrum(0, 40, 'configure', stokes_shift=19)
    p.at_spectrum(0, 44, 'W', 'COMMIT_SPECTRUM_LO', 40)
    p.at_spectrum(0, 48, 'W', 'CONTROL', 0x8, error=True)
    p.at_spectrum(0, 52, 'R', 'STATUS')
    p.at_spectrum(0, 56, 'R', 'STOKES_SHIFT')

    # Host sequence: poll STATUS until START_LOADING is 0, then arm again.
    # Spectra 3 to 39 keep Stokes shift 17, and spectrum 40 on uses 19.
    p.poll('loaded', 0, 80, 'START_LOADING', every=16)
    p.after_poll('loaded', 4, 'W', 'CONTROL', 0x8)
    p.after_poll('loaded', 12, 'R', 'STATUS')
    p.at_spectrum(120, 40, 'stop')
    p.run(100 + 150 * p.frame_cycles)
    return p.build()
