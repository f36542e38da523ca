def scenario(p):
    p.size(17)
    p.seed(117)
    p.noise(rms=20)
    p.fb_table(gain=60)
    # one ring 0 record is 1,179,776 bytes at this size
    p.ring(0, size=0x400000)
    p.configure(0, integ_length=64, sk_m=16, stokes_shift=18, fb_enable=1, fb_channel_log2=0,
                fb_time_sum=1, fb_bits=0, fb_shift=10)
    p.start(100)
    p.at_spectrum(150, 40, 'stop')
    p.run(100 + 180 * p.frame_cycles)
    return p.build()
