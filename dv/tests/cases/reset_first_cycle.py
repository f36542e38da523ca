def scenario(p):
    p.size(10)
    p.seed(129)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=10)
    p.start(100)

    # Both resets land mid-spectrum with samples arriving and ring 1 bursts on
    # the bus. The first is followed by an access in the first cycle after rst_n
    # rises, the second by one in the first cycle after the internal reset
    # releases. After each reset the AXI slave offers a response with no burst
    # behind it, which the block must not take.
    p.list_records_before_reset()
    p.reset_response()
    first = 100 + 60 * p.frame_cycles + 50
    p.reset(first, length=20, access='rise')

    # the setup after a reset loads both tables again, about ten cycles an entry
    restart = first + 40 * p.points
    p.configure(restart - 200, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1,
                fb_shift=10)
    p.start(restart)
    second = restart + 40 * p.frame_cycles + 77
    p.reset(second, length=20, access='release')

    restart = second + 40 * p.points
    p.configure(restart - 200, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1,
                fb_shift=10)
    p.start(restart)
    p.at_spectrum(250, 40, 'stop', run=2)
    p.run(restart + 280 * p.frame_cycles)
    return p.build()
