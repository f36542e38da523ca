def scenario(p):
    p.size(10)
    p.seed(147)
    p.noise(rms=20)
    p.coefficients = None

    # identification, write-only registers and the commit and status words
    p.read(0, 'ID', 0x4B460100)
    p.read(0, 'BUILD', 10)
    p.read(0, 'CONTROL', 0)
    p.read(0, 'HISTOGRAM_CONTROL', 0)
    p.read(0, 'STATUS')
    p.read(0, 'STATUS', 0, 0x1F)
    p.read(0, 'COMMIT_SPECTRUM_LO')
    p.read(0, 'COMMIT_SPECTRUM_HI')
    p.read(0, 'CONFIG_COUNT', 0)
    p.read(0, 'IRQ_ENABLE', 0)
    p.read(0, 'IRQ_STATUS', 0, 0x383)
    p.read(0, 'FFT_OVERFLOW', 0)

    # every shadow at its reset value, and the live and ring registers
    for name in ('FFT_SHIFT', 'STOKES_SHIFT', 'SK_M', 'SK_S2_SHIFT', 'SK_T_LO', 'SK_T_HI',
                 'INTEG_LENGTH', 'FB_CONTROL', 'FB_TIME_SUM', 'DIODE_CONTROL', 'DIODE_PERIOD',
                 'DIODE_ON', 'SOURCE_CONTROL', 'SOURCE_TONE_STEP'):
        p.read(0, name)
    p.read(0, 'INGRESS_CONTROL', 127 << 8)
    p.read(0, 'HISTOGRAM_CYCLES', 65536)
    for ring in (0, 1):
        p.read(0, 'RING%d_HEAD' % ring, 0)
        p.read(0, 'RING%d_IRQ_COUNT' % ring, 1)
        p.read(0, 'RING%d_IRQ_TIMEOUT' % ring, 0)
    p.read(0, 'PFB_COEF_INDEX', 0)
    p.read(0, 'FB_GAIN_INDEX', 0)
    p.read(0, 'HISTOGRAM_INDEX', 0)

    # bits that are not listed read 0, and geometry bits [11:0] read 0
    p.write(200, 'SK_M', 0xFFFFFFFF)
    p.read(200, 'SK_M')
    p.write(200, 'FB_CONTROL', 0xFFFFFFFF)
    p.read(200, 'FB_CONTROL')
    p.write(200, 'DIODE_CONTROL', 0xFFFFFFFF)
    p.read(200, 'DIODE_CONTROL')
    p.write(200, 'COMMIT_SPECTRUM_HI', 0xFFFFFFFF)
    p.read(200, 'COMMIT_SPECTRUM_HI')
    p.write(200, 'RING0_CONTROL', 0)
    p.write(200, 'RING0_BASE_LO', 0x10000ABC)
    p.read(200, 'RING0_BASE_LO', 0x10000000)
    p.write(200, 'RING0_SIZE', 0x00100FFF)
    p.read(200, 'RING0_SIZE', 0x00100000)
    p.write(200, 'RING0_CONTROL', 1)
    p.write(200, 'INGRESS_CONTROL', 0xFFFFFFFF)
    p.read(200, 'INGRESS_CONTROL', 0xFF01)
    p.write(200, 'INGRESS_CONTROL', 127 << 8)
    p.write(200, 'RING1_IRQ_COUNT', 0xFFFFFFFF)
    p.read(200, 'RING1_IRQ_COUNT', 0xFFFF)
    p.write(200, 'RING1_IRQ_COUNT', 1)

    # a shadow write with a strobe low is refused
    p.write(200, 'STOKES_SHIFT', 5, error=True, strobe=0x7)
    p.read(200, 'STOKES_SHIFT')

    # A reset while a commit is armed leaves no commit pending, the PPS checker
    # unlocked and every register back at its default. The default PPS train
    # locks the checker on its third edge, about 5,300 cycles in.
    p.configure(400, fb_channel_log2=0, fb_bits=0, fb_shift=0, fb_enable=0, sk_m=64,
                diode_enable=0, diode_settle=0)
    p.write(6000, 'IRQ_ENABLE', 0x40)
    p.arm(6000, 5, stokes_shift=20, integ_length=128)
    p.read(6000, 'STATUS')
    p.read(6000, 'IRQ_STATUS')
    p.write(6000, 'STOKES_SHIFT', 3, error=True)
    p.reset(6200, length=16)
    p.read(6300, 'STATUS', 0, 0x3FF)
    p.read(6300, 'IRQ_STATUS', 0)
    p.read(6300, 'IRQ_ENABLE', 0)
    p.read(6300, 'STOKES_SHIFT')
    p.read(6300, 'INTEG_LENGTH')
    p.write(6300, 'STOKES_SHIFT', 3)
    p.read(6300, 'STOKES_SHIFT')
    p.read(6300, 'COMMIT_SPECTRUM_LO')
    p.run(8000)
    return p.build()
