from kfs_model import control, dispersion
from kfs_model.common import Sizes

LOG2_POINTS = 12
TIME_SUM = 2
# filterbank input behind the pin beat at this size
FILTERBANK_LATENCY = 1097
RESET_RECORD = 60
# the setup is loaded again after a reset, PFB coefficients included
SETUP_AFTER_RESET = 100000


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(308)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    curve = dispersion.delay_curve(LOG2_POINTS, 4, 1500.0)
    loaded = p.search_curve(0, curve)
    search = dict(search_enable=1, search_groups=1, search_widths=2, search_shift=0,
                  search_hold=0, search_dk=6, search_threshold=0x0100)
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, **search)
    p.start(loaded + 100)
    p.at_spectrum(3 + TIME_SUM * (RESET_RECORD - 4), 0, 'R', 'CANDIDATE_LEVEL')
    p.list_records_before_reset()
    p.run(loaded + 100 + (3 + TIME_SUM * RESET_RECORD) * p.frame_cycles)

    # The reset falls 60 cycles into the walk of a record, which begins 14
    # cycles after its close, with samples still arriving.
    plan = control.plan(p.build(), Sizes(LOG2_POINTS))
    start = plan.runs[0]['start'] - plan.offset
    close = start + (3 + TIME_SUM * RESET_RECORD) * p.frame_cycles + FILTERBANK_LATENCY - 1
    reset = close + 14 + 60
    p.reset(reset, access='rise')

    # AFTER THE RESET
    # The queue is empty, SEARCH_STATUS and the count read 0, and the curve is
    # kept, so writing the count alone admits the search again.
    after = reset + SETUP_AFTER_RESET
    p.read(after, 'CANDIDATE_LEVEL')
    for word in range(4):
        p.read(after, 'CANDIDATE_DATA%d' % word)
    p.read(after, 'SEARCH_STATUS')
    p.read(after, 'SEARCH_CURVE_COUNT')
    p.read(after, 'STAT_CANDIDATES_DROPPED')
    p.read(after, 'IRQ_STATUS')
    p.write(after, 'SEARCH_CURVE_INDEX', 37)
    p.read(after, 'SEARCH_CURVE_DATA')
    p.search_curve_count(after + 40, p.points // 32)
    p.configure(after + 100, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, **search)
    p.start(after + 200)
    p.read(after + 200 + 20 * p.frame_cycles, 'SEARCH_STATUS')
    p.read(after + 200 + 20 * p.frame_cycles, 'CANDIDATE_LEVEL')
    stop = after + 200 + (3 + TIME_SUM * 40) * p.frame_cycles
    p.stop(stop)
    p.read_queue(stop + 4 * p.frame_cycles)
    p.run(stop + 8 * p.frame_cycles)
    return p.build()
