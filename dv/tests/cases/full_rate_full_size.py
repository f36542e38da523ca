def scenario(p):
    p.size(17)
    p.seed(119)
    p.noise(rms=20)
    p.fb_table(gain=60)
    # a ring 0 record is 1,179,776 bytes at this size, so three fit
    p.ring(0, size=0x400000)
    p.axi_slave(ready_low_percent=40, max_latency=768)
    p.configure(0, integ_length=64, sk_m=16, stokes_shift=18, fb_enable=1, fb_channel_log2=0,
                fb_time_sum=1, fb_bits=0, fb_shift=10)
    p.start(100)

    # Record r dumps from spectrum 82 + 64 r to 142 + 64 r. The run ends after
    # spectrum 336, between the dumps of records 3 and 4, so no record is open
    # and the drop counters must read zero.
    p.at_spectrum(336, 40, 'stop')
    p.run(100 + 368 * p.frame_cycles)
    return p.build()
