from kfs_model import dispersion

LOG2_POINTS = 12
TIME_SUM = 2
RUN_RECORDS = 120


def gain_word(channel):
    gain, offset = 430 + 3 * channel, -2
    return gain | ((offset & 0xFF) << 16)


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(311)
    p.noise(rms=20)
    channels = p.points // 32
    # the setup loads these gains before the curve
    p.fb_table(gain=477)
    curve = dispersion.delay_curve(LOG2_POINTS, 4, 1500.0, inverted=True)
    loaded = p.search_curve(0, curve)
    search = dict(search_enable=1, search_groups=1, search_widths=3, search_shift=3,
                  search_hold=2, search_dk=5, search_threshold=0x0300)
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, **search)

    # CURVE AFTER THE GAINS
    p.write(loaded + 10, 'SEARCH_CURVE_INDEX', 5)
    p.read(loaded + 10, 'SEARCH_CURVE_DATA')
    p.write(loaded + 10, 'SEARCH_CURVE_INDEX', channels - 1)
    p.read(loaded + 10, 'SEARCH_CURVE_DATA')
    p.write(loaded + 10, 'FB_GAIN_INDEX', 5)
    p.read(loaded + 10, 'FB_GAIN_DATA')
    p.read(loaded + 10, 'FB_GAIN_DATA')
    p.start(loaded + 200)
    stop = 3 + TIME_SUM * RUN_RECORDS
    p.at_spectrum(stop, 40, 'stop')
    p.at_spectrum(stop + 4, 0, 'queue')

    # GAINS AFTER THE CURVE
    # New gains for the searched channels, written once the chain is idle
    p.at_spectrum(stop + 6, 0, 'W', 'FB_GAIN_INDEX', 0)
    for channel in range(channels):
        p.at_spectrum(stop + 6, 0, 'W', 'FB_GAIN_DATA', gain_word(channel))
    p.at_spectrum(stop + 6, 0, 'W', 'SEARCH_CURVE_INDEX', 0)
    p.at_spectrum(stop + 6, 0, 'R', 'SEARCH_CURVE_DATA')
    p.at_spectrum(stop + 6, 0, 'R', 'SEARCH_CURVE_DATA')
    p.at_spectrum(stop + 6, 0, 'W', 'SEARCH_CURVE_INDEX', 100)
    p.at_spectrum(stop + 6, 0, 'R', 'SEARCH_CURVE_DATA')
    p.at_spectrum(stop + 6, 0, 'W', 'FB_GAIN_INDEX', 0)
    p.at_spectrum(stop + 6, 0, 'R', 'FB_GAIN_DATA')
    p.at_spectrum(stop + 6, 0, 'W', 'FB_GAIN_INDEX', channels - 1)
    p.at_spectrum(stop + 6, 0, 'R', 'FB_GAIN_DATA')
    p.at_spectrum(stop + 6, 0, 'R', 'FB_GAIN_DATA')
    p.at_spectrum(stop + 10, 0, 'W', 'CONTROL', 1)

    p.at_spectrum(3 + TIME_SUM * RUN_RECORDS, 40, 'stop', run=1)
    p.at_spectrum(3 + TIME_SUM * RUN_RECORDS + 4, 0, 'queue', run=1)
    p.run(loaded + 200 + (2 * stop + 20) * p.frame_cycles)
    return p.build()
