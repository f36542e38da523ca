from kfs_model import dispersion

LOG2_POINTS = 12
# Commits at S = 1 and H_c = 1. A commit at spectrum A ends the run with the
# close mark of spectrum A - 1 in E, where time sample A - R - 2 of a run that
# restarted at spectrum R is merged.
# With this seed, at A = 42 that merge adds a worse sample to the H taken one
# sample before, q reaches H_c, and step 4 pushes in E + 1, so nothing is left
# for E + 2.
FIRST_COMMIT = 42
# At A = 84 that merge replaces H, which is then pushed in E + 2.
SECOND_COMMIT = 84
# At S = 3, 64 trials of W = 1 and dk = 0 take at least 512 channel steps a
# walk, so a commit at the second spectrum of a record ends the run inside
# the walk of the record before. H_c = 255 keeps H held up to the run end.
WALK_COMMIT = 3 + 3 * 20 + 1


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(305)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    loaded = p.search_curve(0, dispersion.delay_curve(LOG2_POINTS, 4, 1500.0))

    # S = 1
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=1, fb_bits=0, fb_shift=15,
                search_enable=1, search_groups=1, search_widths=2, search_shift=2, search_hold=1,
                search_dk=1, search_threshold=0x0300)
    p.start(loaded + 100)
    p.at_spectrum(FIRST_COMMIT - 12, 0, 'arm', FIRST_COMMIT)
    p.at_spectrum(FIRST_COMMIT + 6, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(SECOND_COMMIT - 12, 0, 'arm', SECOND_COMMIT)
    p.at_spectrum(SECOND_COMMIT + 6, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(SECOND_COMMIT + 20, 40, 'stop')
    p.at_spectrum(SECOND_COMMIT + 24, 0, 'queue')

    # S = 3
    p.at_spectrum(SECOND_COMMIT + 30, 0, 'configure', fb_time_sum=3, fb_shift=16,
                  search_groups=4, search_widths=1, search_dk=0, search_hold=255,
                  search_threshold=0x0200)
    p.at_spectrum(SECOND_COMMIT + 31, 0, 'W', 'CONTROL', 1)
    p.at_spectrum(WALK_COMMIT - 15, 0, 'arm', WALK_COMMIT, run=1)
    p.at_spectrum(WALK_COMMIT + 6, 0, 'R', 'SEARCH_STATUS', run=1)
    p.at_spectrum(WALK_COMMIT + 90, 40, 'stop', run=1)
    p.at_spectrum(WALK_COMMIT + 94, 0, 'queue', run=1)
    p.run(loaded + 100 + 300 * p.frame_cycles)
    return p.build()
