from kfs_model import dispersion

LOG2_POINTS = 12
TIME_SUM = 2
RECORDS = 200


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(303)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    loaded = p.search_curve(0, dispersion.delay_curve(LOG2_POINTS, 4, 1500.0))

    # 32 trials with delays 0 to 31 and a threshold of 3.5 sigma, which gives
    # about a dozen entries over the run
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, search_enable=1, search_groups=2, search_widths=3, search_shift=4,
                search_hold=2, search_dk=1, search_threshold=0x0380)
    p.start(loaded + 100)

    # READOUTS WHILE RUNNING AND AFTER THE STOP
    p.at_spectrum(3 + TIME_SUM * 120, 100, 'queue')
    p.at_spectrum(3 + TIME_SUM * 120, 400, 'R', 'CANDIDATE_LEVEL')
    stop = 3 + TIME_SUM * RECORDS
    p.at_spectrum(stop, 40, 'stop')
    p.at_spectrum(stop + 10, 0, 'R', 'CANDIDATE_LEVEL')
    p.at_spectrum(stop + 10, 20, 'queue')
    p.at_spectrum(stop + 12, 0, 'R', 'STAT_CANDIDATES_DROPPED')
    p.run(loaded + 100 + (stop + 14) * p.frame_cycles)
    return p.build()
