def scenario(p):
    p.size(10)
    p.seed(102)
    p.constant(20, pols='x')
    p.tone(frequency=0.5, amplitude=30, pols='y')
    p.noise(rms=2)
    p.fb_table(gain=1)
    p.configure(0, integ_length=64, sk_m=16, stokes_shift=24, fft_shift=0x3FF,
                fb_enable=1, fb_channel_log2=0, fb_time_sum=1, fb_bits=0, fb_shift=8)
    p.start(100)
    p.at_spectrum(150, 40, 'stop')
    p.run(100 + 180 * p.frame_cycles)
    return p.build()
