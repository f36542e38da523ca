import os


def scenario(p):
    p.size(10)
    p.seed(int(os.environ.get('KFS_CASE_SEED', 171)))
    p.noise(rms=20)
    p.configure(0, integ_length=64, sk_m=64, sk_s2_shift=10)
    p.start(100)

    # With L = M the record with base B is complete after spectrum B + 124 and
    # its dump begins at B + 128, so a commit at A from B + 125 to B + 128 loses
    # it. The loss is counted in STAT_DROPPED0 and in the next header.

    # Record 67, inside the window, counted in record 194
    p.at_spectrum(170, 30, 'arm', 194, sk_t_hi=20000)

    # Record 258 at A = B + 128, the last spectrum of its window
    p.at_spectrum(360, 30, 'arm', 386, sk_t_hi=20001)

    # Record 386 is one spectrum short of complete at A = 510, so nothing is counted
    # and record 510 carries the count of record 258 alone
    p.at_spectrum(490, 30, 'arm', 510, sk_t_hi=20002)

    # Record 574 at A = B + 125, the first spectrum of its window
    p.at_spectrum(680, 30, 'arm', 699, sk_t_hi=20003)

    # The stop aborts record 699 during its dump, which counts it
    p.at_spectrum(850, 40, 'stop')
    p.run(100 + 880 * p.frame_cycles)
    return p.build()
