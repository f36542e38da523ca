from kfs_model import dispersion

LOG2_POINTS = 12
# Heaviest admitted loads of the Transient search note's Sizes table for
# V = N/32, a curve from 0 to 65,535 and k_0 = 0. Each run goes on well past
# D_max records, so every trial completes a sample in every walk.
SLOW = dict(fb_time_sum=1, fb_shift=15, search_groups=1, search_widths=4, search_dk=1)
FAST = dict(fb_time_sum=2, fb_shift=16, search_groups=2, search_widths=4, search_dk=1)
SLOW_RECORDS = 80
FAST_RECORDS = 80


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(314)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    loaded = p.search_curve(0, dispersion.delay_curve(LOG2_POINTS, 4, 1500.0))
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_bits=0, search_enable=1,
                search_shift=3, search_hold=2, search_threshold=0x0300, **SLOW)
    p.start(loaded + 100)
    p.at_spectrum(20, 0, 'R', 'SEARCH_STATUS')

    slow_end = 3 + SLOW_RECORDS
    p.at_spectrum(slow_end, 40, 'stop')
    p.at_spectrum(slow_end + 4, 0, 'queue')
    p.at_spectrum(slow_end + 6, 0, 'configure', **FAST)
    p.at_spectrum(slow_end + 8, 0, 'W', 'CONTROL', 1)
    p.at_spectrum(20, 0, 'R', 'SEARCH_STATUS', run=1)
    fast_end = 3 + 2 * FAST_RECORDS
    p.at_spectrum(fast_end, 40, 'stop', run=1)
    p.at_spectrum(fast_end + 4, 0, 'queue', run=1)
    p.run(loaded + 100 + (slow_end + fast_end + 20) * p.frame_cycles)
    return p.build()
