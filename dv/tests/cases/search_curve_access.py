from kfs_model import control, dispersion
from kfs_model.common import Sizes

LOG2_POINTS = 12
TIME_SUM = 2
RUN_RECORDS = 100
# The frame_start of a spectrum is at the filterbank input 1,097 cycles after
# its pin beat, so record t closes 1,096 cycles after the pin beat of spectrum
# 3 + (t + 1)S, and its walk begins 14 cycles later.
WALK = 1096 + 14


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(313)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    channels = p.points // 32
    curve = dispersion.delay_curve(LOG2_POINTS, 4, 1500.0)
    loaded = p.search_curve(0, curve)
    # the heaviest admitted load at S = 2, whose walks take most of a record
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, search_enable=1, search_groups=2, search_widths=4, search_shift=3,
                search_hold=3, search_dk=1, search_threshold=0x0300)
    p.start(loaded + 100)

    # WRITES WHILE RUNNING
    p.at_spectrum(30, 0, 'W', 'SEARCH_CURVE_INDEX', 3)
    p.at_spectrum(30, 0, 'W', 'SEARCH_CURVE_DATA', 7, error=True)
    p.at_spectrum(30, 0, 'R', 'SEARCH_CURVE_INDEX')
    p.at_spectrum(30, 0, 'W', 'SEARCH_CURVE_COUNT', 64, error=True)
    p.at_spectrum(30, 0, 'R', 'SEARCH_CURVE_COUNT')

    # READS DURING WALKS
    for record in (40, 41, 60):
        spectrum = 3 + (record + 1) * TIME_SUM
        p.at_spectrum(spectrum, WALK, 'W', 'SEARCH_CURVE_INDEX', record)
        for _ in range(6):
            p.at_spectrum(spectrum, WALK, 'R', 'SEARCH_CURVE_DATA')
    p.at_spectrum(3 + 81 * TIME_SUM, WALK + 300, 'W', 'SEARCH_CURVE_INDEX', channels - 2)
    p.at_spectrum(3 + 81 * TIME_SUM, WALK + 300, 'R', 'SEARCH_CURVE_DATA')
    p.at_spectrum(3 + 81 * TIME_SUM, WALK + 300, 'R', 'SEARCH_CURVE_DATA')

    stop = 3 + TIME_SUM * RUN_RECORDS
    p.at_spectrum(stop, 40, 'stop')
    p.at_spectrum(stop + 1, 0, 'W', 'SEARCH_CURVE_INDEX', 0)
    p.run(loaded + 100 + (2 * stop + 40) * p.frame_cycles)

    # WRITES FROM THE FIRST IDLE CYCLE
    # A data write with its access cycle nine cycles before the first idle
    # cycle i is refused, and the next, with access cycle i, is accepted. The
    # model times a table access from the end of its longest wait, so the
    # refused write keeps that wait clear of i. The new curve halves every
    # delay.
    plan = control.plan(p.build(), Sizes(LOG2_POINTS))
    idle = plan.runs[0]['idle'] - plan.offset
    p.write(idle - 10, 'SEARCH_CURVE_DATA', 0, error=True)
    new_curve = [int(value) // 2 for value in curve]
    for value in new_curve:
        p.write(idle - 1, 'SEARCH_CURVE_DATA', value)
    p.write(idle - 1, 'SEARCH_CURVE_COUNT', channels)
    p.write(idle - 1, 'SEARCH_CURVE_INDEX', 0)
    p.read(idle - 1, 'SEARCH_CURVE_DATA')
    p.read(idle - 1, 'SEARCH_CURVE_DATA')
    # The candidate the STOP pushed was found with the old curve
    p.read_queue(idle + 2000)

    p.start(idle + 4000)
    p.at_spectrum(3 + TIME_SUM * RUN_RECORDS, 40, 'stop', run=1)
    p.at_spectrum(3 + TIME_SUM * RUN_RECORDS + 4, 0, 'queue', run=1)
    return p.build()
