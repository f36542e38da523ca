def scenario(p):
    rng = p.draw(2026)
    p.size(10)
    p.seed(118)
    p.noise(rms=rng.choice([16, 20, 28]))
    p.tone(frequency=rng.uniform(0.02, 0.48), amplitude=rng.choice([2, 8, 20]))
    p.rfi(frequency=rng.uniform(0.05, 0.45), amplitude=40, start_cycle=3000,
          on_cycles=300, period_cycles=2000)
    m = rng.choice([16, 32, 64])
    length = m * rng.choice([4, 8])
    p.fb_table(gain=lambda index: 40 + index % 50, offset=lambda index: index % 7 - 3)
    p.configure(0, integ_length=length, sk_m=m, sk_s2_shift=rng.choice([8, 10, 12]),
                sk_t_lo=4000, sk_t_hi=20000, stokes_shift=rng.choice([16, 17]),
                fb_enable=1, fb_channel_log2=rng.randint(0, 6), fb_time_sum=rng.randint(1, 9),
                fb_bits=rng.randint(0, 2), fb_shift=rng.randint(8, 14))
    p.start(100)
    p.at_spectrum(3 * length + 2 * m + 40, 40, 'stop')
    p.run(100 + (3 * length + 2 * m + 50) * p.frame_cycles)
    return p.build()
