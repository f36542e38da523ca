def scenario(p):
    p.size(10)
    p.seed(152)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.axi_slave(ready_low_percent=40, max_latency=200)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=16, fb_shift=14)
    p.write(0, 'IRQ_ENABLE', 0x180)
    p.start(100)
    p.judge_records_before_reset()

    # The first stray falls in the dump of ring 0 record 67 and halts the block,
    # so that record and every later one is dropped. The second stray, with
    # AWREADY high in its own cycle, meets the halted block and counts nothing.
    p.axi_stray(178, 0)
    p.axi_stray(306, 0, aw=True)
    p.at_spectrum(200, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(200, 0, 'R', 'STATUS')
    p.at_spectrum(200, 0, 'W', 'IRQ_STATUS', 0x180)
    p.at_spectrum(330, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(330, 40, 'stop')

    # a reset alone brings the block back
    reset = 100 + 370 * p.frame_cycles
    p.reset(reset, length=20)
    restart = reset + 40 * p.points
    p.configure(restart - 200, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=16,
                fb_shift=14)
    p.start(restart)
    p.at_spectrum(10, 0, 'R', 'STATUS', run=1)
    p.at_spectrum(230, 40, 'stop', run=1)
    p.run(restart + 260 * p.frame_cycles)
    return p.build()
