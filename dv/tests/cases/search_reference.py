import os
import sys

import numpy as np

from kfs_model import config, control, dispersion, regs, search
from kfs_model.common import HEADER_BYTES, Sizes

LOG2_POINTS = 17
TIME_SUM = 2
# Trial 63 completes its first sample in the walk of record 819, so the last
# 30 walks of the run carry the full load of the Admission table.
RECORDS = 850
GROUPS, WIDTHS, DK = 4, 8, 13
# With a shift of 6 the spread grows so much during an 8-sample pulse that the
# pulse often scores best at width 4. A shift of 7 gives a warm-up of 256 samples.
SEARCH = dict(search_enable=1, search_groups=GROUPS, search_widths=WIDTHS, search_shift=7,
              search_hold=8, search_k0=0, search_dk=DK, search_threshold=0x0800)
# trial, boxcar width and output time of the planted pulse
TRIAL, WIDTH, TIME = 37, 8, 300

# Reference configuration of the Transient search note (Admission)
REFERENCE = {'words': 4792, 'rmw': 3376, 'cost': 24980, 'walk_bound': 26648}
BUDGET = 491310


def curve():
    # u falls from 65,535 at output channel 0 to 0 at the top of the band
    return dispersion.delay_curve(LOG2_POINTS, 4, 1500.0)


def scenario(p):
    p.size(LOG2_POINTS)
    p.seed(317)
    p.noise(rms=20)
    p.fb_table(gain=1431, entries=p.points // 32)
    # one ring 0 record is 1,179,776 bytes at this size
    p.ring(0, size=0x400000)
    loaded = p.search_curve(0, curve())
    p.configure(loaded, fb_enable=1, fb_channel_log2=4, fb_time_sum=TIME_SUM, fb_bits=0,
                fb_shift=16, **SEARCH)
    p.start(loaded + 100)
    p.at_spectrum(20, 0, 'R', 'SEARCH_STATUS')

    # READOUTS AT FULL LOAD AND AFTER THE STOP
    p.at_spectrum(3 + TIME_SUM * (RECORDS - 20), 100, 'queue')
    stop = 3 + TIME_SUM * RECORDS
    p.at_spectrum(stop, 40, 'stop')
    p.at_spectrum(stop + 4, 0, 'R', 'SEARCH_STATUS')
    p.at_spectrum(stop + 4, 20, 'queue')
    p.at_spectrum(stop + 5, 0, 'R', 'CANDIDATE_LEVEL')
    p.at_spectrum(stop + 5, 20, 'R', 'STAT_CANDIDATES_DROPPED')
    p.run(loaded + 100 + (stop + 8) * p.frame_cycles)

    plan = control.plan(p.build(), Sizes(LOG2_POINTS))
    first = plan.runs[0]['start'] - plan.offset + 3 * p.frame_cycles
    lag = search.delay_table(curve(), DK * np.arange(16 * GROUPS))
    p.dispersed_pulse(start_cycle=first, delays=lag[TRIAL], time=TIME, width=WIDTH, rms=2.5,
                      time_sum=TIME_SUM)
    return p.build()


# MODEL CHECK
def filterbank_values(case_dir):
    """Values of every ring 1 record, in spectrum order."""
    spectra, values, beats = [], [], []
    with open(os.path.join(case_dir, 'expected_ring1.txt')) as f:
        for line in f:
            if line.startswith('R '):
                spectra.append(int(line.split()[1], 16))
                beats = []
                values.append(beats)
            else:
                beats.append(int(line, 16).to_bytes(16, 'little'))
    channels = (1 << LOG2_POINTS) // 32
    rows = [np.frombuffer(b''.join(record), dtype=np.uint8)[HEADER_BYTES:HEADER_BYTES + channels]
            for record in values]
    return spectra, np.array(rows, dtype=np.int64)


def queue_reads(case_dir):
    """Entries that apb.txt expects from the CANDIDATE_DATA reads, in read order."""
    data = [regs.REGISTERS['CANDIDATE_DATA%d' % word] for word in range(4)]
    words = []
    with open(os.path.join(case_dir, 'apb.txt')) as f:
        for line in f:
            fields = line.split()
            if fields[1] == 'R' and int(fields[2], 16) in data:
                assert int(fields[2], 16) == data[len(words) % 4], 'read order at %s' % line
                words.append(int(fields[3], 16))
    return [search.Entry.from_words(words[i:i + 4]) for i in range(0, len(words), 4)]


def check(case_dir):
    """Model side of the case, on the files that gen_case.py wrote into case_dir:
    the admission figures of the note, every trial completing samples, the series
    against the NumPy brute force, and the pulse found at its trial, width and
    spectrum by the model search and by the float search."""
    spectra, values = filterbank_values(case_dir)
    assert spectra == [3 + TIME_SUM * t for t in range(RECORDS)], 'ring 1 records'

    filterbank = {'enable': 1, 'c': 4, 'S': TIME_SUM, 'bits': 8}
    cfg = config.make(**SEARCH)
    record = TIME_SUM * (1 << LOG2_POINTS) // 8
    closes = [record * (t + 1) for t in range(RECORDS)]
    channels = values.shape[1]
    run = search.process(search.Run(1 << LOG2_POINTS, filterbank, cfg, curve(), channels, 0,
                                    closes[-1] + record, 3, values, closes))
    assert run.reason == search.ADMITTED, 'run refused, reason %d' % run.reason

    layout = run.layout
    figures = {'words': layout.words, 'rmw': int(layout.rmw.sum()), 'cost': layout.cost,
               'walk_bound': layout.walk_bound}
    assert figures == REFERENCE, 'admission figures %s' % figures
    assert layout.budget == BUDGET and layout.rate_ok, 'rate budget %d' % layout.budget
    largest = run.table.max(axis=1)
    assert list(largest) == [DK * d for d in range(16 * GROUPS)], 'largest delays'
    assert int(run.table.min()) == 0, 'smallest delay'

    # records 0 to RECORDS - 2 are walked and merged
    for d, samples in enumerate(run.series):
        assert samples.first == 0 and len(samples.values) == RECORDS - 1 - int(largest[d]), \
            'samples of trial %d' % d
    brute = dispersion.dedisperse(values[:-1], run.table)
    for d, (mine, theirs) in enumerate(zip(run.series, brute)):
        assert mine.first == theirs.first and np.array_equal(mine.values, theirs.values), \
            'series of trial %d' % d
    event = dispersion.find_event(brute, WIDTHS)
    assert (event['trial'], event['width'], event['time']) == (TRIAL, WIDTH, TIME), \
        'float search %s' % (event,)

    entries = [entry for _, entry, _ in run.pushes]
    assert entries == queue_reads(case_dir), 'queue reads of apb.txt'
    best = max(entries, key=lambda e: e.score / max(e.sigma, 1))
    found = (best.trial, 1 << best.width, best.spectrum)
    assert found == (TRIAL, WIDTH, 3 + TIME_SUM * TIME), 'best entry %s' % (best,)
    print('%d entries, best trial %d width %d spectrum %d, float search snr %.1f'
          % ((len(entries),) + found + (event['snr'],)))


if __name__ == '__main__':
    if len(sys.argv) != 2:
        sys.exit('usage: search_reference.py <directory written by gen_case.py>')
    sys.exit(check(sys.argv[1]))
