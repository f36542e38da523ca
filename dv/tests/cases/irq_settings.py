RING0 = 0x1
RING1 = 0x2


def scenario(p):
    p.size(10)
    p.seed(151)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=100)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=32, fb_shift=16)
    p.write(0, 'RING0_IRQ_COUNT', 1000)
    p.write(0, 'RING1_IRQ_COUNT', 1000)
    p.write(0, 'IRQ_ENABLE', RING0 | RING1)
    p.start(100)

    def setting(spectrum, name, value, clear):
        # the ring bits of IRQ_STATUS are read back and cleared after every write
        p.at_spectrum(spectrum, 0, 'W', name, value)
        p.at_spectrum(spectrum, 20, 'R', 'IRQ_STATUS')
        p.at_spectrum(spectrum, 20, 'W', 'IRQ_STATUS', clear)
        p.at_spectrum(spectrum, 20, 'R', 'IRQ_STATUS')

    # Ring 1 record j is published near spectrum 37 + 32 j, ring 0 record r
    # near spectrum 146 + 64 r. Each write below falls between publications.
    setting(120, 'RING1_IRQ_COUNT', 2, RING1)           # three waiting, count lowered
    setting(150, 'RING1_IRQ_COUNT', 5, RING1)           # one waiting, count raised
    setting(210, 'RING1_IRQ_TIMEOUT', 100, RING1)       # three waiting, timer far past 100
    setting(240, 'RING1_IRQ_TIMEOUT', 0, RING1)
    setting(241, 'RING1_IRQ_COUNT', 1000, RING1)
    setting(300, 'RING1_IRQ_TIMEOUT', 1000000, RING1)   # two waiting, timeout above the timer
    setting(305, 'RING1_IRQ_TIMEOUT', 3000, RING1)      # lowered below the timer
    setting(310, 'RING1_IRQ_TIMEOUT', 0, RING1)
    setting(365, 'RING1_IRQ_COUNT', 0, RING1)           # two waiting, 0 acts as 1

    setting(290, 'RING0_IRQ_COUNT', 3, RING0)           # three waiting, count lowered to three
    setting(350, 'RING0_IRQ_TIMEOUT', 20000, RING0)     # one waiting, timeout above the timer
    setting(410, 'RING0_IRQ_TIMEOUT', 5000, RING0)      # two waiting, lowered below the timer

    p.expect_setting_requests(6)
    p.at_spectrum(420, 40, 'stop')
    p.run(100 + 450 * p.frame_cycles)
    return p.build()
