import os


def scenario(p):
    p.size(10)
    p.seed(int(os.environ.get('KFS_CASE_SEED', 172)))
    p.noise(rms=20)
    p.configure(0, integ_length=64, sk_m=64, sk_s2_shift=10)

    # With L = M and runs from spectrum 3 the record with base B is complete
    # after spectrum B + 124 and its dump begins at B + 128. A stop whose last
    # spectrum is from B + 124 to B + 127 loses it, and the loss is counted in
    # STAT_DROPPED0 and in the next header. Each run starts well after the drain.
    last_spectra = [
        191,  # record 67 at B + 124, the first spectrum of its window
        126,  # record 3 one spectrum short of complete, nothing counted
        127,  # record 3 at B + 124, counted with no record published
        194,  # record 67 at B + 127, the last spectrum of its window
        195,  # record 67 opens its dump and is aborted, which counts it
    ]
    start = 100
    for run, last in enumerate(last_spectra):
        p.start(start)
        p.at_spectrum(last, 40, 'stop', run=run)
        start += (last + 12) * p.frame_cycles
    p.run(start + 20 * p.frame_cycles)
    return p.build()
