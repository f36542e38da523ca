def scenario(p):
    p.size(10)
    p.seed(124)
    p.noise(rms=20)
    p.fb_table(gain=lambda index: 60 + index % 40)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=4, fb_shift=12)
    p.start(100)

    # Filterbank record 20 holds spectra 83 to 86, and its payload leaves while
    # spectrum 86 passes the filterbank, 2.7 spectra after its pins. The stop is
    # written near the middle of that payload, so record 20 must complete, and
    # the partial sum of spectra 87 to 89 never reaches the DMA.
    p.at_spectrum(89, 20, 'stop')
    p.expect_stops_filterbank_open(1)

    # a second run sums from its own restart spectrum
    p.start(100 + 110 * p.frame_cycles)
    p.at_spectrum(90, 20, 'stop', run=1)
    p.run(100 + 240 * p.frame_cycles)
    return p.build()
