def scenario(p):
    p.size(10)
    p.seed(113)
    # the pins carry noise, which the test source replaces
    p.noise(rms=5)
    p.drop_valid_in_spectrum('x', 30, 10, length=4)
    p.fb_table(gain=200)
    p.configure(0, integ_length=64, sk_m=16, source_enable=1, source_tone_step=0x0A3D70A4,
                source_tone_amplitude=10, source_noise_amplitude=35, stokes_shift=18,
                fft_shift=0x0AAAB,
                fb_enable=1, fb_channel_log2=3, fb_time_sum=2, fb_bits=2, fb_shift=16)
    p.start(100)
    # the commit changes the tone step and turns the noise down
    p.at_spectrum(100, 20, 'arm', 110, source_tone_step=0x1999999A, source_noise_amplitude=10)
    p.at_spectrum(250, 40, 'stop')
    p.run(100 + 280 * p.frame_cycles)
    return p.build()
