def scenario(p):
    p.size(10)
    p.seed(162)
    p.noise(rms=20)
    p.fb_table(gain=100)
    period = 3000
    p.write(0, 'PPS_PERIOD', period)
    p.write(0, 'PPS_TOLERANCE', 4)
    edges = [1000 + k * period for k in range(12)]
    for cycle in edges:
        p.pps(cycle)
    p.configure(100, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=12)
    p.write(120, 'COMMIT_SPECTRUM_LO', 40)

    # An APB line in cycle c has its access in c+1, so these ARMs come in the
    # start pulse cycle, first of a start on PPS and then of a START held while
    # the chain drains. Both are refused and arm nothing.
    p.start_on_pps(edges[3] + 500)
    p.at_spectrum(0, -1, 'W', 'CONTROL', 0x8, error=True)
    p.at_spectrum(0, 4, 'R', 'STATUS')
    p.at_spectrum(0, 20, 'configure', stokes_shift=19)
    p.poll('loaded', 0, 601, 'START_LOADING', every=2)
    p.after_poll('loaded', 4, 'W', 'CONTROL', 0x8)
    p.at_spectrum(60, 40, 'stop')
    p.at_spectrum(60, 50, 'W', 'CONTROL', 0x1)

    p.at_spectrum(0, -1, 'W', 'CONTROL', 0x8, error=True, run=1)
    p.at_spectrum(0, 4, 'R', 'STATUS', run=1)
    p.at_spectrum(30, 40, 'stop', run=1)
    p.run(edges[5] + 110 * p.frame_cycles)
    return p.build()
