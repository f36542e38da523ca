import os


def scenario(p):
    p.size(10)
    p.seed(int(os.environ.get('KFS_CASE_SEED', 171)))
    p.noise(rms=20)
    p.configure(0, integ_length=64, sk_m=64, sk_s2_shift=10)
    p.start(100)
    # With L = M, record 1 (base 67) is complete after spectrum 191 and block 0
    # would begin its dump at 195. A commit at 194 discards it without a count,
    # so STAT_DROPPED0 and the next header's drop_count stay 0.
    p.at_spectrum(170, 30, 'arm', 194, sk_t_hi=20000)
    # The stop falls between two records, so it drops nothing either
    p.at_spectrum(447, 40, 'stop')
    p.run(100 + 480 * p.frame_cycles)
    return p.build()
