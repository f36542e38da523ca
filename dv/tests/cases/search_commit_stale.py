import numpy as np

from kfs_model import control, dispersion, search
from kfs_model.common import Sizes

LOG2_POINTS = 12
TIME_SUM = 2
GROUPS, DK = 1, 6
TRIAL, WIDTH, TIME = 9, 4, 100
# Trial 9 has D = 54, so the pulse's last boxcar sample (output time 103)
# completes in the walk of record 157 and is merged at the close of record
# 158. The commit at the record after that ends the run with the pulse held.
COMMIT = 3 + TIME_SUM * 159
RUN_SPECTRA = COMMIT + TIME_SUM * 110


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(306)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    curve = dispersion.delay_curve(LOG2_POINTS, 4, 1500.0)
    loaded = p.search_curve(0, curve)
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, search_enable=1, search_groups=GROUPS, search_widths=4,
                search_shift=3, search_hold=4, search_dk=DK, search_threshold=0x0500)
    p.start(loaded + 100)

    # A commit that changes no search field
    p.at_spectrum(COMMIT - 20, 0, 'arm', COMMIT)
    p.at_spectrum(COMMIT + 6, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(RUN_SPECTRA, 40, 'stop')
    p.at_spectrum(RUN_SPECTRA + 4, 0, 'queue')
    p.run(loaded + 100 + (RUN_SPECTRA + 8) * p.frame_cycles)

    plan = control.plan(p.build(), Sizes(LOG2_POINTS))
    first = plan.runs[0]['start'] - plan.offset + 3 * p.frame_cycles
    lag = search.delay_table(curve, DK * np.arange(16 * GROUPS))
    p.dispersed_pulse(start_cycle=first, delays=lag[TRIAL], time=TIME, width=WIDTH, rms=7,
                      time_sum=TIME_SUM)
    return p.build()
