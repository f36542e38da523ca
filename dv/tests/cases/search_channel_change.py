from kfs_model import dispersion

LOG2_POINTS = 12
TIME_SUM = 2
# Each commit comes at the second spectrum of a record, so the run ends while
# the walk of the record before it runs. At C = 1 the filterbank takes every
# accumulator word, the search region included.
TO_WIDE = 3 + TIME_SUM * 60 + 1
BACK = TO_WIDE + 80 + 1
STOP = BACK + TIME_SUM * 60


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(309)
    p.noise(rms=20)
    p.fb_table(gain=477)
    loaded = p.search_curve(0, dispersion.delay_curve(LOG2_POINTS, 4, 1500.0))

    # The heaviest admitted load at S = 2
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, search_enable=1, search_groups=2, search_widths=4, search_shift=3,
                search_hold=2, search_dk=1, search_threshold=0x0300)
    p.start(loaded + 100)
    p.at_spectrum(20, 0, 'R', 'SEARCH_STATUS')

    # C = 1, refused for the filterbank
    p.at_spectrum(TO_WIDE - 16, 0, 'arm', TO_WIDE, fb_channel_log2=0)
    p.at_spectrum(TO_WIDE + 8, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(TO_WIDE + 8, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(TO_WIDE + 8, 20, 'W', 'IRQ_STATUS', 1 << 10)

    # Back to C = 16 with the same search
    p.at_spectrum(BACK - 16, 0, 'arm', BACK, fb_channel_log2=4)
    p.at_spectrum(BACK + 4, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(BACK + 4, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(STOP, 40, 'stop')
    p.at_spectrum(STOP + 4, 0, 'queue')
    p.run(loaded + 100 + (STOP + 8) * p.frame_cycles)
    return p.build()
