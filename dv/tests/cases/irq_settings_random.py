def scenario(p):
    p.size(10)
    p.seed(155)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=60)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=1, fb_shift=16)
    p.write(0, 'IRQ_ENABLE', 0x3)
    p.start(100)

    # Ring 1 publishes about once a spectrum, so settings written at random
    # cycles meet counts and timers at, below and above their limits.
    draw = p.draw(155)
    cycle = 100 + 8 * p.frame_cycles
    end = 100 + 220 * p.frame_cycles
    while cycle < end:
        ring = draw.choice((0, 1, 1))
        if draw.random() < 0.5:
            p.write(cycle, 'RING%d_IRQ_COUNT' % ring, draw.choice((0, 1, 2, 3, 4, 6, 1000)))
        else:
            p.write(cycle, 'RING%d_IRQ_TIMEOUT' % ring,
                    draw.choice((0, draw.randrange(1, 400), draw.randrange(1, 4000))))
        if draw.random() < 0.2:
            p.read(cycle + 4, 'IRQ_STATUS')
            p.write(cycle + 4, 'IRQ_STATUS', 0x3)
        cycle += draw.randrange(20, 300)
    # The count belongs to the default draw, and other seeds may give fewer
    p.expect_setting_requests(1 if p.reseeded else 12)
    p.at_spectrum(230, 40, 'stop')
    p.run(100 + 260 * p.frame_cycles)
    return p.build()
