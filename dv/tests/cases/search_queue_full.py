from kfs_model import dispersion

LOG2_POINTS = 12
TIME_SUM = 2
# The push of time sample t comes in c_{t+1} + 2, the frame_start of spectrum
# 3 + (t + 2)S at the filterbank input plus one cycle. The filterbank input
# trails the pin beat by 1,097 cycles at this size.
PUSH_OFFSET = 1097 + 1
# a readout of one entry reads CANDIDATE_DATA3 nine cycles after its line
READOUT_D3 = 9
ATTEMPTS = 4


def push_slot(p, t, run=0, first=3):
    """Queue readout of one entry whose CANDIDATE_DATA3 read falls on the push
    slot of time sample t."""
    p.at_spectrum(first + (t + 2) * TIME_SUM, PUSH_OFFSET - READOUT_D3, 'queue', entries=1,
                  run=run)


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(304)
    p.noise(rms=20)
    p.fb_table(gain=477, entries=p.points // 32)
    loaded = p.search_curve(0, dispersion.delay_curve(LOG2_POINTS, 4, 1500.0))

    # With T = 0, a = 0, W = 1 and H_c = 0 a time sample passes when any trial
    # rises above its last sample, and each is pushed on its own.
    search = dict(search_enable=1, search_groups=1, search_widths=1, search_shift=0,
                  search_hold=0, search_dk=6, search_threshold=0)
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, **search)
    p.start(loaded + 100)

    # FULL QUEUE
    # The queue is full by time sample 180 and drops from then on. Readouts on
    # the push slots make a pop meet a push with the queue full.
    p.at_spectrum(3 + 180 * TIME_SUM, 0, 'R', 'CANDIDATE_LEVEL')
    p.at_spectrum(3 + 180 * TIME_SUM, 10, 'R', 'STAT_CANDIDATES_DROPPED')
    p.at_spectrum(3 + 180 * TIME_SUM, 20, 'R', 'IRQ_STATUS')
    p.at_spectrum(3 + 180 * TIME_SUM, 30, 'W', 'IRQ_STATUS', 1 << 11)
    for t in range(200, 200 + ATTEMPTS):
        push_slot(p, t)

    # POPS ON CONSECUTIVE ACCESSES
    burst = 3 + 210 * TIME_SUM
    for _ in range(8):
        p.at_spectrum(burst, 0, 'R', 'CANDIDATE_DATA3')
    p.at_spectrum(burst, 0, 'R', 'CANDIDATE_LEVEL')
    p.at_spectrum(burst, 40, 'R', 'STAT_CANDIDATES_DROPPED')

    # The stop's push and a readout of every entry left
    stop = 3 + 220 * TIME_SUM
    p.at_spectrum(stop, 40, 'stop')
    p.at_spectrum(stop + 10, 0, 'queue')
    p.at_spectrum(stop + 14, 0, 'R', 'CANDIDATE_LEVEL')
    p.at_spectrum(stop + 14, 10, 'R', 'CANDIDATE_DATA0')
    p.at_spectrum(stop + 14, 20, 'R', 'CANDIDATE_DATA3')
    p.at_spectrum(stop + 14, 30, 'R', 'STAT_CANDIDATES_DROPPED')
    p.at_spectrum(stop + 14, 40, 'R', 'IRQ_STATUS')

    # EMPTY QUEUE
    # A new run starts with the queue empty. Its first push can come in time
    # sample 2, after the two samples of the warm-up, and readouts on the
    # first push slots make a pop of the empty queue meet it.
    p.at_spectrum(stop + 16, 0, 'W', 'CONTROL', 1)
    for t in range(2, 2 + ATTEMPTS):
        push_slot(p, t, run=1)
    p.at_spectrum(3 + 20 * TIME_SUM, 0, 'stop', run=1)
    p.at_spectrum(3 + 20 * TIME_SUM + 10, 0, 'queue', run=1)
    p.run(loaded + 100 + (stop + 90) * p.frame_cycles)
    return p.build()
