RING0 = 0x1
RING1 = 0x2


def scenario(p):
    p.size(10)
    p.seed(121)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=32, fb_shift=16)
    p.write(0, 'RING0_IRQ_COUNT', 2)
    p.write(0, 'RING1_IRQ_COUNT', 3)
    p.write(0, 'IRQ_ENABLE', RING0 | RING1)
    p.start(100)

    # Ring 0 record r is published near spectrum 146 + 64 r, ring 1 record j
    # near spectrum 37 + 32 j. Reads sit halfway between publications.
    p.at_spectrum(117, 0, 'R', 'IRQ_STATUS', RING1, RING1)
    p.at_spectrum(117, 0, 'W', 'IRQ_STATUS', RING1)
    p.at_spectrum(117, 0, 'R', 'IRQ_STATUS', 0, RING1)
    p.at_spectrum(149, 0, 'R', 'IRQ_STATUS', 0, RING1)
    p.at_spectrum(181, 0, 'R', 'IRQ_STATUS', 0, RING1)
    p.at_spectrum(213, 0, 'R', 'IRQ_STATUS', RING1, RING1)
    p.at_spectrum(213, 0, 'W', 'IRQ_STATUS', RING1)
    p.at_spectrum(213, 0, 'R', 'IRQ_STATUS', 0, RING1)

    p.at_spectrum(178, 40, 'R', 'IRQ_STATUS', 0, RING0)
    p.at_spectrum(242, 40, 'R', 'IRQ_STATUS', RING0, RING0)
    p.at_spectrum(242, 40, 'W', 'IRQ_STATUS', RING0)
    p.at_spectrum(242, 40, 'R', 'IRQ_STATUS', 0, RING0)
    p.at_spectrum(306, 40, 'R', 'IRQ_STATUS', 0, RING0)
    p.at_spectrum(370, 40, 'R', 'IRQ_STATUS', RING0, RING0)
    p.at_spectrum(370, 40, 'W', 'IRQ_STATUS', RING0 | RING1)
    p.at_spectrum(370, 40, 'R', 'IRQ_STATUS', 0, RING0)

    p.at_spectrum(420, 40, 'stop')
    p.run(100 + 450 * p.frame_cycles)
    return p.build()
