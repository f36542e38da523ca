def scenario(p):
    p.size(10)
    p.seed(128)
    p.disable_rings()
    # the ramp plays while the chain is stopped, and noise once it runs
    p.ramp(0, 3000)
    p.noise(rms=20, start_cycle=3000)
    p.live(200, align_check_enable=1)
    p.corrupt('x', 500, 3, 0x55)
    # the same beat failing on both lanes counts once
    p.corrupt('x', 700, 1, 0x00)
    p.corrupt('y', 700, 5, 0x00)
    # a bad byte 0 costs two beats
    p.corrupt('y', 900, 0, 0x11)
    # the ramp runs on through invalid beats, so the next valid beat is off
    p.drop_valid('x', 1200, 2)
    p.live(2000, align_check_enable=0)
    p.corrupt('x', 2200, 2, 0x01)
    p.live(2500, align_check_enable=1)
    p.corrupt('y', 2700, 7, 0x02)
    p.live(2900, align_check_enable=0)

    p.configure(3000, integ_length=64, sk_m=16)
    p.live(3000, overrange_level=40)
    p.start(3500)
    p.drop_valid_in_spectrum('y', 10, 20, length=6)
    p.at_spectrum(40, 40, 'stop')
    # every sample is overrange at level 0
    p.live(3500 + 60 * p.frame_cycles, overrange_level=0)
    p.start(3500 + 70 * p.frame_cycles)
    p.at_spectrum(5, 40, 'stop', run=1)
    p.run(3500 + 110 * p.frame_cycles)
    return p.build()
