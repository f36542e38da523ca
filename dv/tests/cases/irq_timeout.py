RING0 = 0x1
RING1 = 0x2


def scenario(p):
    p.size(10)
    p.seed(122)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=32, fb_shift=16)

    # the counts are never reached, so only the timeouts request
    p.write(0, 'RING0_IRQ_COUNT', 100)
    p.write(0, 'RING0_IRQ_TIMEOUT', 2000)
    p.write(0, 'RING1_IRQ_COUNT', 100)
    p.write(0, 'RING1_IRQ_TIMEOUT', 1000)
    p.write(0, 'IRQ_ENABLE', RING0 | RING1)
    p.start(100)

    # Ring 1 record j is published near spectrum 38 + 32 j and requests 7.8
    # spectra later, ring 0 record r near spectrum 148 + 64 r and 15.6 later.
    p.at_spectrum(50, 0, 'R', 'IRQ_STATUS', RING1, RING1)
    p.at_spectrum(50, 0, 'W', 'IRQ_STATUS', RING1)
    p.at_spectrum(50, 0, 'R', 'IRQ_STATUS', 0, RING1)
    p.at_spectrum(74, 0, 'R', 'IRQ_STATUS', 0, RING1)
    p.at_spectrum(82, 0, 'R', 'IRQ_STATUS', RING1, RING1)
    p.at_spectrum(82, 0, 'W', 'IRQ_STATUS', RING1)
    p.at_spectrum(82, 0, 'R', 'IRQ_STATUS', 0, RING1)
    p.at_spectrum(100, 0, 'R', 'IRQ_STATUS', 0, RING1)

    p.at_spectrum(178, 0, 'R', 'IRQ_STATUS', RING0, RING0)
    p.at_spectrum(178, 0, 'W', 'IRQ_STATUS', RING0)
    p.at_spectrum(178, 0, 'R', 'IRQ_STATUS', 0, RING0)
    p.at_spectrum(220, 0, 'R', 'IRQ_STATUS', 0, RING0)
    p.at_spectrum(236, 0, 'R', 'IRQ_STATUS', RING0, RING0)
    p.at_spectrum(236, 0, 'W', 'IRQ_STATUS', RING0)
    p.at_spectrum(236, 0, 'R', 'IRQ_STATUS', 0, RING0)
    p.at_spectrum(260, 0, 'R', 'IRQ_STATUS', 0, RING0)

    p.at_spectrum(300, 40, 'stop')
    p.run(100 + 330 * p.frame_cycles)
    return p.build()
