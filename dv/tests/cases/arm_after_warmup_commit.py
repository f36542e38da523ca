def scenario(p):
    p.size(10)
    p.seed(163)
    p.noise(rms=20)
    p.fb_table(gain=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)

    # Armed while stopped at spectrum 2, which the PFB warm-up never emits, so
    # spectrum 3 reaches the filterbank with the commit's count and never with
    # the start's. START_LOADING still clears when spectrum 3 arrives.
    p.arm(50, 2, stokes_shift=18)
    p.start(100)
    p.at_spectrum(0, 40, 'R', 'STATUS')

    # Poll until START_LOADING is 0, then commit a new Stokes shift at 60
    p.poll('loaded', 0, 80, 'START_LOADING', every=16)
    p.after_poll('loaded', 4, 'configure', stokes_shift=19)
    p.after_poll('loaded', 12, 'W', 'COMMIT_SPECTRUM_LO', 60)
    p.after_poll('loaded', 16, 'W', 'CONTROL', 0x8)
    p.after_poll('loaded', 24, 'R', 'STATUS')
    p.at_spectrum(120, 40, 'stop')
    p.run(100 + 150 * p.frame_cycles)
    return p.build()
