import sys

import numpy as np

from kfs_model import chain, control, dispersion, search
from kfs_model.common import Sizes

LOG2_POINTS = 12
TIME_SUM = 2
RECORDS = 240
GROUPS, WIDTHS, DK = 1, 5, 6
# trial, boxcar width and output time of the planted pulse
TRIAL, WIDTH, TIME = 9, 4, 100


def curve():
    # inverted band, so u rises from 0 at output channel 0
    return dispersion.delay_curve(LOG2_POINTS, 4, 1500.0, inverted=True)


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(301)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    loaded = p.search_curve(0, curve())
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, search_enable=1, search_groups=GROUPS, search_widths=WIDTHS,
                search_shift=6, search_hold=4, search_dk=DK, search_threshold=0x0800)
    p.start(loaded + 100)

    # STATUS AND INTERRUPT WHILE SEARCHING
    p.at_spectrum(20, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(20, 10, 'R', 'SEARCH_CURVE_COUNT')

    stop = 3 + TIME_SUM * RECORDS
    p.at_spectrum(stop - 20, 0, 'R', 'IRQ_STATUS')
    p.at_spectrum(stop, 40, 'stop')
    p.at_spectrum(stop + 10, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(stop + 10, 20, 'queue')
    p.at_spectrum(stop + 12, 0, 'R', 'CANDIDATE_LEVEL')
    p.run(loaded + 100 + (stop + 16) * p.frame_cycles)

    # The pulse is placed from the start beat, which the plan gives
    plan = control.plan(p.build(), Sizes(LOG2_POINTS))
    first = plan.runs[0]['start'] - plan.offset + 3 * p.frame_cycles
    lag = search.delay_table(curve(), DK * np.arange(16 * GROUPS))
    p.dispersed_pulse(start_cycle=first, delays=lag[TRIAL], time=TIME, width=WIDTH, rms=7,
                      time_sum=TIME_SUM)
    return p.build()


def check():
    """Model side of the case: the series against the NumPy brute force and the
    pulse found at its trial, width and spectrum."""
    from kfs_model import scenario as scenario_module
    result = chain.run_case(scenario(scenario_module.Scenario()))
    run = result.search[0]
    assert run.reason == search.ADMITTED, 'run refused, reason %d' % run.reason
    brute = dispersion.dedisperse(run.run.values[:-1], run.table)
    for d, (mine, theirs) in enumerate(zip(run.series, brute)):
        assert mine.first == theirs.first and np.array_equal(mine.values, theirs.values), \
            'series of trial %d' % d
    entries = [entry for _, entry, _ in run.pushes]
    best = max(entries, key=lambda e: e.score / max(e.sigma, 1))
    found = (best.trial, 1 << best.width, best.spectrum)
    assert found == (TRIAL, WIDTH, 3 + TIME_SUM * TIME), 'best entry %s' % (best,)
    print('%d entries, best trial %d width %d spectrum %d' % ((len(entries),) + found))


if __name__ == '__main__':
    sys.exit(check())
