def scenario(p):
    p.size(10)
    p.seed(163)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=150)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=4, fb_shift=12)
    p.write(0, 'IRQ_ENABLE', 0x180)
    p.start(100)
    p.judge_records_before_reset()

    # Ring 0 records 3 and 67 reach the DMA by spectra 147 and 211 and are published
    # before the fault, and record 131 is dumped across it.
    # The slave answers a burst after its AW and before its WLAST, and not again.
    p.axi_fault(236, 17, 'before_wlast')
    p.at_spectrum(252, 30, 'R', 'STATUS')
    p.at_spectrum(252, 30, 'R', 'IRQ_STATUS')
    p.at_spectrum(252, 30, 'W', 'IRQ_STATUS', 0x180)

    # no further error event while the halted block drops its records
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
