import sys

import numpy as np

from kfs_model import chain, control, dispersion, search
from kfs_model.common import Sizes

LOG2_POINTS = 12
TIME_SUM = 2
RECORDS = 240
GROUPS, WIDTHS, DK = 1, 5, 5
# The reference sits above the band, so the smallest u is 1,845, and
# K0.u_min >= 2^15 gives every trial a smallest delay m_d of 1 or more.
REFERENCE_MHZ = 2600.0
K0 = 18
TRIAL, WIDTH, TIME = 6, 2, 110


def curve():
    # u falls from the bottom of the band at output channel 0
    return dispersion.delay_curve(LOG2_POINTS, 4, 1500.0, reference=REFERENCE_MHZ)


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(302)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    loaded = p.search_curve(0, curve())
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, search_enable=1, search_groups=GROUPS, search_widths=WIDTHS,
                search_shift=6, search_hold=3, search_k0=K0, search_dk=DK,
                search_threshold=0x0700)
    p.start(loaded + 100)
    p.at_spectrum(20, 0, 'R', 'SEARCH_STATUS')

    stop = 3 + TIME_SUM * RECORDS
    p.at_spectrum(stop, 40, 'stop')
    p.at_spectrum(stop + 10, 20, 'queue')
    p.run(loaded + 100 + (stop + 14) * p.frame_cycles)

    plan = control.plan(p.build(), Sizes(LOG2_POINTS))
    first = plan.runs[0]['start'] - plan.offset + 3 * p.frame_cycles
    lag = search.delay_table(curve(), K0 + DK * np.arange(16 * GROUPS))
    p.dispersed_pulse(start_cycle=first, delays=lag[TRIAL], time=TIME, width=WIDTH, rms=7,
                      time_sum=TIME_SUM)
    return p.build()


def check():
    """Model side of the case: m_d > 0 for every trial, the series against the
    NumPy brute force and the pulse found at its trial, width and spectrum."""
    from kfs_model import scenario as scenario_module
    result = chain.run_case(scenario(scenario_module.Scenario()))
    run = result.search[0]
    assert run.reason == search.ADMITTED, 'run refused, reason %d' % run.reason
    assert int(run.table.min(axis=1).min()) > 0, 'a trial has m_d = 0'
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
