def scenario(p):
    p.size(10)
    p.seed(169)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=300)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=2, fb_shift=11)
    p.write(0, 'IRQ_ENABLE', 0x180)
    p.start(100)

    # The block halts on a response in a burst's own AW cycle, and the reset comes
    # while records still arrive and the halted block drops them, with an access
    # in the first cycle after rst_n rises. Records before the reset may be published.
    p.list_records_before_reset()
    p.axi_fault(160, 40, 'aw_cycle')
    p.at_spectrum(180, 30, 'R', 'STATUS')
    reset = 100 + 240 * p.frame_cycles + 61
    p.reset(reset, length=20, access='rise')

    restart = reset + 40 * p.points
    p.configure(restart - 200, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=2,
                fb_shift=11)
    p.start(restart)
    p.at_spectrum(10, 30, 'R', 'STATUS', run=1)
    p.at_spectrum(10, 30, 'R', 'IRQ_STATUS', run=1)
    p.at_spectrum(230, 40, 'stop', run=1)
    p.run(restart + 260 * p.frame_cycles)
    return p.build()
