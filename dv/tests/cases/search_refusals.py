from kfs_model import dispersion

LOG2_POINTS = 12
TIME_SUM = 2
STEP = 24   # spectra between commits
ADMITTED = dict(search_groups=1, search_widths=3, search_k0=0, search_dk=5)


def commit(p, spectrum, **fields):
    """Commit at a spectrum, then SEARCH_STATUS and IRQ_STATUS after the verdict
    and a clear of SEARCH_REFUSED, so the next refusal sets it again."""
    p.at_spectrum(spectrum - 12, 0, 'arm', spectrum, **fields)
    p.at_spectrum(spectrum + 4, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(spectrum + 4, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(spectrum + 4, 20, 'W', 'IRQ_STATUS', 1 << 10)


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(312)
    p.noise(rms=20)
    p.fb_table(gain=477)
    curve = dispersion.delay_curve(LOG2_POINTS, 4, 1500.0)
    loaded = p.search_curve(0, curve)

    # FILTERBANK, C = 8
    p.configure(loaded, fb_enable=1, fb_channel_log2=3, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, search_enable=1, search_shift=3, search_hold=2,
                search_threshold=0x0300, **ADMITTED)
    # SEARCH_REFUSED and CANDIDATE drive the irq pin, which is checked every cycle
    p.write(loaded, 'IRQ_ENABLE', (1 << 10) | (1 << 11))
    p.start(loaded + 100)
    p.at_spectrum(12, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(12, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(12, 20, 'W', 'IRQ_STATUS', 1 << 10)

    # CHANNELS, C = 32 under a curve loaded for C = 16
    at = 30
    commit(p, at, fb_channel_log2=5)
    # DIODE, switching every 16 spectra
    at += STEP
    commit(p, at, fb_channel_log2=4, diode_enable=1, diode_period=16, diode_on=8)
    # DELAY, D_0 = 5,000
    at += STEP
    commit(p, at, diode_enable=0, search_k0=5000)
    # FIT, 256 trials of W = 8
    at += STEP
    commit(p, at, search_k0=0, search_groups=16, search_widths=8, search_dk=1)
    # RATE, 64 trials that fit in 204 of 240 words at S = 2
    at += STEP
    commit(p, at, search_groups=4, search_widths=1, search_dk=0)
    # FILTERBANK, the filterbank off
    at += STEP
    commit(p, at, fb_enable=0)
    # Admitted, with a lower threshold, so the run pushes candidates
    at += STEP
    commit(p, at, fb_enable=1, search_threshold=0x0200, **ADMITTED)
    # CANDIDATE cleared between the pushes of the admitted run
    p.at_spectrum(at + 2 * STEP + 14, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(at + 2 * STEP + 14, 10, 'W', 'IRQ_STATUS', 1 << 11)
    at += 4 * STEP
    p.at_spectrum(at, 40, 'stop')
    p.at_spectrum(at + 4, 0, 'R', 'SEARCH_STATUS')

    # CURVE, u(10) below u(11) in a falling curve, written once the chain is idle
    p.at_spectrum(at + 6, 0, 'W', 'SEARCH_CURVE_INDEX', 10)
    p.at_spectrum(at + 6, 0, 'W', 'SEARCH_CURVE_DATA', int(curve[11]) - 1)
    p.at_spectrum(at + 8, 0, 'W', 'CONTROL', 1)
    p.at_spectrum(12, 0, 'R', 'SEARCH_STATUS', run=1)
    p.at_spectrum(12, 10, 'R', 'IRQ_STATUS', run=1)
    p.at_spectrum(30, 40, 'stop', run=1)
    # REFUSED and REASON hold after the run end
    p.at_spectrum(34, 0, 'R', 'SEARCH_STATUS', run=1)
    p.at_spectrum(34, 10, 'queue', run=1)
    p.run(loaded + 100 + (at + 50) * p.frame_cycles)
    return p.build()
