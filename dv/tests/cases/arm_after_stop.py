INGRESS_RUNNING = 0x8


def scenario(p):
    p.size(10)
    p.seed(154)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=4, fb_shift=12)
    p.start(100)

    # The stop ends the run after spectrum 100, and the ingress sends that
    # spectrum to its end, so an ARM for spectrum 50 inside it is late.
    p.at_spectrum(100, 20, 'stop')
    p.at_spectrum(100, 60, 'arm', 50, integ_length=128, sk_m=32)
    p.at_spectrum(100, 70, 'R', 'STATUS')
    p.at_spectrum(100, 70, 'R', 'STATUS', INGRESS_RUNNING, INGRESS_RUNNING)
    p.at_spectrum(100, 80, 'R', 'IRQ_STATUS')

    # Once INGRESS_RUNNING is 0 the same ARM is accepted and waits for the next run
    p.at_spectrum(103, 0, 'R', 'STATUS', 0, INGRESS_RUNNING)
    p.at_spectrum(103, 10, 'arm', 50, integ_length=128, sk_m=32, fb_time_sum=6)
    p.at_spectrum(103, 20, 'R', 'STATUS')
    p.start(100 + 130 * p.frame_cycles)
    p.at_spectrum(60, 0, 'R', 'STATUS', run=1)
    p.at_spectrum(460, 40, 'stop', run=1)
    p.run(100 + 620 * p.frame_cycles)
    return p.build()
