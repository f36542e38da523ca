from kfs_model import dispersion

LOG2_POINTS = 12
HEAVY = dict(search_groups=2, search_widths=4, search_dk=1)   # heaviest admitted at S = 2
LIGHT = dict(search_groups=1, search_widths=4, search_dk=1)   # heaviest admitted at S = 1
# The first commit comes at the second spectrum of a record, while the walk of
# the record before it runs.
TO_FAST = 3 + 2 * 60 + 1
TO_SLOW = TO_FAST + 60
# The heavy search at S = 1 fits and is refused for its rate
TO_FAST_HEAVY = TO_SLOW + 2 * 50 + 1
STOP = TO_FAST_HEAVY + 30


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(310)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    loaded = p.search_curve(0, dispersion.delay_curve(LOG2_POINTS, 4, 1500.0))
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=2, fb_bits=0, fb_shift=16,
                search_enable=1, search_shift=3, search_hold=2, search_threshold=0x0300,
                **HEAVY)
    p.start(loaded + 100)

    p.at_spectrum(TO_FAST - 16, 0, 'arm', TO_FAST, fb_time_sum=1, fb_shift=15, **LIGHT)
    p.at_spectrum(TO_FAST + 4, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(TO_SLOW - 16, 0, 'arm', TO_SLOW, fb_time_sum=2, fb_shift=16, **HEAVY)
    p.at_spectrum(TO_SLOW + 4, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(TO_FAST_HEAVY - 16, 0, 'arm', TO_FAST_HEAVY, fb_time_sum=1, fb_shift=15)
    p.at_spectrum(TO_FAST_HEAVY + 4, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(TO_FAST_HEAVY + 4, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(STOP, 40, 'stop')
    p.at_spectrum(STOP + 4, 0, 'queue')
    p.run(loaded + 100 + (STOP + 8) * p.frame_cycles)
    return p.build()
