def scenario(p):
    p.size(10)
    p.seed(143)
    p.noise(rms=20)
    p.fb_table(gain=60)
    p.ring(0, base=0x10000000, size=0x40000)
    p.ring(1, base=0x20070000, size=0x10000)
    p.axi_slave(ready_low_percent=40, min_latency=100, max_latency=400)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_channel_log2=0, fb_time_sum=1,
                fb_bits=0, fb_shift=10)
    p.start(100)

    # The stall begins between the ends of the ring 1 records of spectra 46 and 47,
    # so both are published whole after it. Later records are cut or dropped.
    p.axi_stall(50, 18, 360)

    # Stop, a smaller ring elsewhere and enable again, all while the held records
    # wait for the bus. Their head offsets lie beyond the new size, and the size
    # is refused once enable is set.
    p.at_spectrum(52, 64, 'stop')
    p.at_spectrum(52, 64, 'W', 'RING1_CONTROL', 0)
    p.at_spectrum(52, 64, 'W', 'RING1_BASE_LO', 0x30009000)
    p.at_spectrum(52, 64, 'W', 'RING1_BASE_HI', 0)
    p.at_spectrum(52, 64, 'W', 'RING1_SIZE', 0x2000)
    p.at_spectrum(52, 64, 'W', 'RING1_TAIL', 0x0400)
    p.at_spectrum(52, 64, 'W', 'RING1_CONTROL', 1)
    p.at_spectrum(52, 64, 'W', 'RING1_SIZE', 0x4000, error=True)

    # The ring starts only once the held records are gone, so a tail written after
    # the enable but before then is the one that head and R take.
    p.at_spectrum(52, 160, 'W', 'RING1_TAIL', 0x0C00)
    p.at_spectrum(52, 170, 'R', 'RING1_TAIL', 0x0C00)
    p.expect_held_starts(1)

    # a second run in the new ring, from that tail
    restart = 100 + 64 * p.frame_cycles
    p.read(restart, 'RING1_HEAD', 0x0C00)
    p.read(restart, 'RING1_SIZE', 0x2000)
    p.start(restart + 4 * p.frame_cycles)
    p.at_spectrum(60, 40, 'stop', run=1)
    p.run(restart + 70 * p.frame_cycles)
    return p.build()
