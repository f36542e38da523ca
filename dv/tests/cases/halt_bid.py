def scenario(p):
    p.size(10)
    p.seed(167)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=35, max_latency=200)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=4, fb_shift=12)
    p.write(0, 'IRQ_ENABLE', 0x180)
    p.start(100)
    p.judge_records_before_reset()

    # Requests of records published before the fault still come after it: ring 1
    # by timeout, and ring 0 when its count is lowered to the records waiting.
    p.write(0, 'RING0_IRQ_COUNT', 3)
    p.write(0, 'RING1_IRQ_COUNT', 1000)
    p.write(0, 'RING1_IRQ_TIMEOUT', 1500)
    p.expect_setting_requests(1)

    # Ring 0 records 3 and 67 reach the DMA by spectra 147 and 211 and are published
    # before the fault, and record 131 is dumped across it.
    # The slave answers a burst with a BID other than 0.
    p.axi_fault(234, 100, 'bid')
    p.at_spectrum(250, 30, 'R', 'STATUS')
    p.at_spectrum(250, 30, 'R', 'IRQ_STATUS')
    p.at_spectrum(250, 30, 'W', 'IRQ_STATUS', 0x180)

    # no further error event while the halted block drops its records
    p.at_spectrum(280, 0, 'W', 'RING0_IRQ_COUNT', 1)
    p.at_spectrum(300, 30, 'R', 'IRQ_STATUS')
    p.at_spectrum(300, 30, 'R', 'STATUS')
    p.at_spectrum(300, 40, 'stop')

    # a reset alone, then the setup that follows every reset and a normal run
    reset = 100 + 340 * p.frame_cycles
    p.reset(reset, length=20)
    restart = reset + 40 * p.points
    p.configure(restart - 200, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=4,
                fb_shift=12)
    p.start(restart)
    p.at_spectrum(10, 30, 'R', 'STATUS', run=1)
    p.at_spectrum(10, 30, 'R', 'IRQ_STATUS', run=1)
    p.at_spectrum(230, 40, 'stop', run=1)
    p.run(restart + 260 * p.frame_cycles)
    return p.build()
