def scenario(p):
    p.size(10)
    p.seed(120)
    p.noise(rms=20)
    p.fb_table(gain=90)
    p.configure(0, integ_length=64, sk_m=16, fb_enable=1, fb_time_sum=2, fb_shift=12)

    # UNMAPPED ADDRESSES
    p.write(10, 0x070C, 0x1234, error=True)
    p.read(10, 0x070C, 0, 0, error=True)
    p.read(10, 0x0720, 0, 0, error=True)
    p.read(10, 0x0002, 0, 0, error=True)
    p.write(10, 0x0320, 1, error=True)
    p.read(10, 0x035C + 4, 0, 0, error=True)

    # READ-ONLY REGISTERS
    p.write(10, 'ID', 0, error=True)
    p.write(10, 'STATUS', 0x1, error=True)
    p.write(10, 'CONFIG_COUNT', 0xFFFF, error=True)
    p.write(10, 'RING0_HEAD', 0x100, error=True)
    p.write(10, 'STAT_SPECTRA', 0, error=True)
    p.read(10, 'ID', 0x4B460100)
    p.read(10, 'STATUS', 0, 0x1FF)
    p.read(10, 'RING0_HEAD', 0)

    # STROBES AND REFUSED COMMANDS
    p.write(10, 'IRQ_ENABLE', 0x3FF, error=True, strobe=0x3)
    p.read(10, 'IRQ_ENABLE', 0)
    p.write(10, 'CONTROL', 0x5, error=True)
    p.read(10, 'STATUS', 0, 0x1FF)

    # SHADOWS WHILE AN ARMED COMMIT WAITS FOR THE RUN
    p.arm(20, 60, integ_length=128, sk_m=32)
    p.read(20, 'STATUS', 0x060, 0x1FF)
    p.write(20, 'SK_M', 64, error=True)
    p.write(20, 'INTEG_LENGTH', 256, error=True)
    p.read(20, 'SK_M', 32)
    p.write(20, 'CONTROL', 0x8, error=True)
    p.write(20, 'COMMIT_SPECTRUM_LO', 77)
    p.read(20, 'COMMIT_SPECTRUM_LO', 77)

    p.start(200)

    # DURING THE RUN, COMMIT STILL PENDING
    p.at_spectrum(20, 30, 'W', 'STOKES_SHIFT', 19, error=True)
    p.at_spectrum(20, 30, 'R', 'STOKES_SHIFT', 17)
    p.at_spectrum(20, 30, 'R', 'STATUS', 0x079, 0x1FF)
    p.at_spectrum(20, 30, 'W', 'CONTROL', 0x1, error=True)
    p.at_spectrum(20, 30, 'W', 'CONTROL', 0xC, error=True)

    # TABLES AND RING GEOMETRY WHILE RUNNING
    p.at_spectrum(30, 10, 'W', 'PFB_COEF_INDEX', 7)
    p.at_spectrum(30, 10, 'W', 'PFB_COEF_DATA', 0x1FFFF, error=True)
    p.at_spectrum(30, 10, 'R', 'PFB_COEF_INDEX', 7)
    p.at_spectrum(30, 10, 'W', 'FB_GAIN_INDEX', 5)
    p.at_spectrum(30, 10, 'W', 'FB_GAIN_DATA', 0x7FFF, error=True)
    p.at_spectrum(30, 10, 'R', 'FB_GAIN_INDEX', 5)
    p.at_spectrum(30, 10, 'W', 'HISTOGRAM_DATA', 1, error=True)
    p.at_spectrum(30, 10, 'W', 'RING1_BASE_LO', 0x30000000, error=True)
    p.at_spectrum(30, 10, 'W', 'RING0_SIZE', 0x1000, error=True)
    p.at_spectrum(30, 10, 'R', 'RING1_BASE_LO', 0x20000000)
    p.at_spectrum(30, 10, 'R', 'RING0_SIZE', 0x100000)

    # AFTER THE COMMIT COMPLETES
    p.at_spectrum(90, 30, 'R', 'STATUS', 0x019, 0x1FF)
    p.at_spectrum(90, 30, 'R', 'IRQ_STATUS', 0x004, 0x004)
    p.at_spectrum(90, 30, 'W', 'STOKES_SHIFT', 18)
    p.at_spectrum(90, 30, 'R', 'STOKES_SHIFT', 18)

    p.at_spectrum(460, 40, 'stop')
    p.run(200 + 490 * p.frame_cycles)
    return p.build()
