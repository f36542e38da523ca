from kfs_model import control, dispersion
from kfs_model.common import Sizes

LOG2_POINTS = 12
TIME_SUM = 3
# The STOP ends the run after the first spectrum of record 21, while the walk
# of record 20 still runs: 64 trials of W = 1 and dk = 0 take at least 512
# channel steps a walk.
STOP_SPECTRUM = 3 + TIME_SUM * 21
NEW_RUN_RECORDS = 30


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(307)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    loaded = p.search_curve(0, dispersion.delay_curve(LOG2_POINTS, 4, 1500.0))
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, search_enable=1, search_groups=4, search_widths=1, search_shift=2,
                search_hold=255, search_dk=0, search_threshold=0x0100)
    p.start(loaded + 100)
    p.at_spectrum(20, 0, 'R', 'SEARCH_STATUS')

    # STOP DURING A WALK
    # A START written while the chain drains is held until the chain is idle.
    p.at_spectrum(STOP_SPECTRUM, 40, 'stop')
    p.at_spectrum(STOP_SPECTRUM + 1, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(STOP_SPECTRUM + 1, 10, 'R', 'IRQ_STATUS')
    p.at_spectrum(STOP_SPECTRUM + 1, 20, 'R', 'CANDIDATE_LEVEL')
    p.at_spectrum(STOP_SPECTRUM + 1, 100, 'W', 'CONTROL', 1)

    # THE NEW RUN
    p.at_spectrum(20, 0, 'R', 'SEARCH_STATUS', run=1)
    p.at_spectrum(3 + TIME_SUM * NEW_RUN_RECORDS, 40, 'stop', run=1)
    p.at_spectrum(3 + TIME_SUM * NEW_RUN_RECORDS + 4, 0, 'queue', run=1)
    p.run(loaded + 100 + (STOP_SPECTRUM + TIME_SUM * NEW_RUN_RECORDS + 20) * p.frame_cycles)

    # CHAIN_BUSY is read two cycles before and in the first idle cycle i, which
    # the plan gives from the drain bound, and SEARCH_STATUS after the last
    # push of the stopped run.
    plan = control.plan(p.build(), Sizes(LOG2_POINTS))
    idle = plan.runs[0]['idle'] - plan.offset
    p.read(idle - 3, 'STATUS')
    p.read(idle - 1, 'STATUS')
    p.read(idle - 1, 'SEARCH_STATUS')
    p.read(idle - 1, 'CANDIDATE_LEVEL')
    return p.build()
