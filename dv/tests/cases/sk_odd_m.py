import os


def scenario(p):
    p.size(10)
    p.seed(int(os.environ.get('KFS_CASE_SEED', 172)))
    p.noise(rms=20)
    p.rfi(frequency=0.3, amplitude=60, start_cycle=20000, on_cycles=2000, period_cycles=30000)
    # M = 48 with the thresholds of kfs_model.sk_math.thresholds(0.01, 48)
    p.configure(0, integ_length=96, sk_m=48, sk_s2_shift=10, sk_t_lo=5986, sk_t_hi=12798)
    p.start(100)
    # M = 80 with T_hi = 0, so every channel with any power is flagged
    p.at_spectrum(400, 30, 'arm', 420, integ_length=80, sk_m=80, sk_s2_shift=11,
                  sk_t_lo=0, sk_t_hi=0)
    # back to M = 16 with open thresholds
    p.at_spectrum(700, 30, 'arm', 720, integ_length=64, sk_m=16, sk_s2_shift=8,
                  sk_t_lo=0, sk_t_hi=65535)
    p.at_spectrum(900, 40, 'stop')
    p.run(100 + 930 * p.frame_cycles)
    return p.build()
