import numpy as np

from . import records, sk_math
from .common import CHANNEL_BLOCKS


class Spectrum:
    """One spectrum as it reaches the SK unit."""

    def __init__(self, number, tag, status, stokes, cfg, run):
        self.number = number
        self.tag = tag          # dict: spectrum, pps_count, sample_offset, config_count, diode_on
        self.status = status    # dict: zero_filled, diode_transition, fft_overflow, saturation_count
        self.stokes = stokes    # (N/2, 4) int64
        self.cfg = cfg
        self.run = run


def tainted(status):
    return bool(status['zero_filled'] or status['diode_transition'])


class SkIntegrator:
    """SK block schedule, kurtosis test, release passes and the integrator."""

    def __init__(self, channels):
        self.channels = channels
        self.block_channels = channels // CHANNEL_BLOCKS
        self.records = []            # finished ring 0 records, in order
        self.flagged_channels = 0    # sum of sk_ctrl_flagged_event
        self.segment = None
        self.log = {}
        self.last_number = None

    # SEGMENTS
    def restart(self, spectrum):
        self.end_segment()
        cfg = spectrum.cfg
        self.run = spectrum.run
        self.segment = {
            'A': spectrum.number, 'L': cfg['integ_length'], 'M': cfg['sk_m'],
            's2_shift': cfg['sk_s2_shift'], 't_lo': cfg['sk_t_lo'], 't_hi': cfg['sk_t_hi'],
        }
        n = self.channels
        self.sums = np.zeros((n, 4), dtype=np.int64)
        self.s2 = np.zeros((n, 2), dtype=np.int64)
        self.block_info = [None] * CHANNEL_BLOCKS
        self.mask = np.zeros(n, dtype=bool)
        self.mask_valid = np.zeros(CHANNEL_BLOCKS, dtype=bool)
        self.word = np.zeros((n, 4), dtype=np.int64)
        self.flag_count = np.zeros(n, dtype=np.int64)
        self.integ_info = [None] * CHANNEL_BLOCKS
        self.open_records = {}
        self.waiting = set()         # complete integrations whose block 0 dump has not begun

    def end_segment(self, stopped=True):
        """Ends the schedule at a restart or a stop. stopped=False is a run cut off
        by a reset or by the end of the case, where no stop pulse reaches the
        integrator."""
        if self.segment is None:
            return
        # a record whose block 0 has dumped but block 15 has not is aborted
        seg = self.segment
        for integ in sorted(self.open_records):
            base = seg['A'] + integ * seg['L']
            self.records.append({'kind': 'abort', 'first_spectrum': base,
                                 'start_spectrum': base + seg['L'] + seg['M'],
                                 'end_spectrum': base + seg['L'] + seg['M'],
                                 'run': self.run})
        # With L = M a complete record can wait for its dump. The restart or stop
        # refuses it with one start beat that carries abort, and the DMA counts it.
        if stopped:
            pulse = self.last_number + 1
            for integ in sorted(self.waiting):
                self.records.append({'kind': 'abort', 'before_dump': True,
                                     'first_spectrum': seg['A'] + integ * seg['L'],
                                     'start_spectrum': pulse, 'end_spectrum': pulse,
                                     'run': self.run})
        self.open_records = {}
        self.waiting = set()
        self.segment = None

    # PER SPECTRUM
    def process(self, spectrum):
        """Returns the filterbank mask of this spectrum (channels,) bool."""
        # The headers need only the tag and status, and a log that kept the powers
        # would hold every spectrum of a long integration.
        self.log[spectrum.number] = Spectrum(spectrum.number, spectrum.tag, spectrum.status,
                                             None, spectrum.cfg, spectrum.run)
        self.last_number = spectrum.number
        seg = self.segment
        a, length, m = seg['A'], seg['L'], seg['M']
        step = length // CHANNEL_BLOCKS
        for c in range(CHANNEL_BLOCKS):
            rel = spectrum.number - a - c * step
            if rel < 0:
                continue
            lo, hi = c * self.block_channels, (c + 1) * self.block_channels
            if rel >= m and rel % m == 0:
                self.release(c, rel // m - 1, lo, hi)
            self.accumulate(c, rel % m, lo, hi, spectrum)
        valid = np.repeat(self.mask_valid, self.block_channels)
        return self.mask & valid

    def accumulate(self, c, position, lo, hi, spectrum):
        seg = self.segment
        values = spectrum.stokes[lo:hi]
        terms = np.stack([sk_math.s2_term(values[:, 0], seg['s2_shift']),
                          sk_math.s2_term(values[:, 1], seg['s2_shift'])], axis=1)
        status = spectrum.status
        if position == 0:
            self.sums[lo:hi] = values
            self.s2[lo:hi] = np.minimum(terms, sk_math.S2_MAX)
            self.block_info[c] = {
                'first': spectrum.number, 'tainted': False, 'diode_on_spectra': 0,
                'overflow_spectra': 0, 'saturation_count': 0,
            }
        else:
            self.sums[lo:hi] += values
            self.s2[lo:hi] = np.minimum(self.s2[lo:hi] + terms, sk_math.S2_MAX)
        info = self.block_info[c]
        info['tainted'] |= tainted(status)
        info['diode_on_spectra'] += int(spectrum.tag['diode_on'])

    def release(self, c, sk_index, lo, hi):
        seg = self.segment
        m, length = seg['M'], seg['L']
        info = self.block_info[c]
        s1, s2 = self.sums[lo:hi], self.s2[lo:hi]
        flag = np.zeros(hi - lo, dtype=bool)
        for pol in range(2):
            flag |= sk_math.flag_polarization(s1[:, pol], s2[:, pol], m, seg['s2_shift'],
                                              seg['t_lo'], seg['t_hi'])
        s2_saturated = (s2[:, 0] == sk_math.S2_MAX) | (s2[:, 1] == sk_math.S2_MAX)
        flag |= s2_saturated
        self.mask[lo:hi] = flag
        self.mask_valid[c] = True

        blanked = info['tainted']
        if blanked:
            released = np.zeros((hi - lo, 4), dtype=np.int64)
            flagged = np.zeros(hi - lo, dtype=bool)
        else:
            released = np.where(flag[:, None], 0, s1)
            flagged = flag
        self.flagged_channels += int(flagged.sum())

        per_integration = length // m
        integ = sk_index // per_integration
        first = sk_index % per_integration == 0
        if first:
            if integ > 0:
                self.dump(c, integ - 1, lo, hi)
            self.word[lo:hi] = released
            self.flag_count[lo:hi] = flagged
            self.integ_info[c] = {'blanked_blocks': 0, 'diode_on_spectra': 0, 's2_saturated': 0}
        else:
            self.word[lo:hi] += released
            self.flag_count[lo:hi] += flagged
        acc = self.integ_info[c]
        if blanked:
            acc['blanked_blocks'] += 1
        else:
            acc['diode_on_spectra'] += info['diode_on_spectra']
            acc['s2_saturated'] += int(s2_saturated.sum())
        # for L > M block 0 has opened the record before it is complete
        last_block = sk_index % per_integration == per_integration - 1
        if c == CHANNEL_BLOCKS - 1 and last_block and integ not in self.open_records:
            self.waiting.add(integ)

    def dump(self, c, integ, lo, hi):
        if c == 0:
            self.open_records[integ] = {'sums': [], 'flags': [], 'blocks': []}
            self.waiting.discard(integ)
        record = self.open_records.get(integ)
        if record is None:
            return
        record['sums'].append(self.word[lo:hi].copy())
        record['flags'].append(self.flag_count[lo:hi].copy())
        record['blocks'].append(dict(self.integ_info[c]))
        if c == CHANNEL_BLOCKS - 1:
            del self.open_records[integ]
            self.finish(integ, record)

    def finish(self, integ, record):
        seg = self.segment
        length = seg['L']
        base = seg['A'] + integ * length
        sums = np.concatenate(record['sums'])
        flags = np.concatenate(record['flags'])
        spectra = [self.log[s] for s in range(base, base + length)]
        first = spectra[0]
        blocks = record['blocks']
        header = {
            'first_spectrum': base,
            'pps_count': first.tag['pps_count'],
            'sample_offset': first.tag['sample_offset'],
            'config_count': first.tag['config_count'],
            'spectra': length,
            'flags': {
                'diode_on': first.tag['diode_on'],
                'zero_filled': any(s.status['zero_filled'] for s in spectra),
                'diode_transition': any(s.status['diode_transition'] for s in spectra),
                'fft_overflow': any(s.status['fft_overflow'] for s in spectra),
                'saturation': any(s.status['saturation_count'] for s in spectra),
                'restart': integ == 0,
            },
            'overflow_spectra': sum(bool(s.status['fft_overflow']) for s in spectra),
            'saturation_count': sum(s.status['saturation_count'] for s in spectra),
            'flagged_blocks': int(flags.sum()),
            'blanked_blocks': sum(b['blanked_blocks'] for b in blocks),
            'block_words': [records.block_word(b['blanked_blocks'], b['diode_on_spectra'])
                            for b in blocks],
            'reserved_14': sum(b['s2_saturated'] for b in blocks),
        }
        payload = records.integrator_payload(sums, flags)
        self.records.append({'kind': 'record', 'first_spectrum': base, 'header': header,
                             'payload': payload, 'start_spectrum': base + length + seg['M'],
                             'end_spectrum': base + length + 15 * (length // 16) + seg['M'],
                             'run': first.run})
        # keep the spectrum log small
        for s in [k for k in self.log if k < base + length - 1 - 2 * length and k < base]:
            del self.log[s]


def time_sum(cfg):
    """Spectra per filterbank record, S."""
    s = cfg['fb_time_sum']
    return 1 if s == 0 else min(s, 256)


class Filterbank:
    def __init__(self, channels):
        self.channels = channels
        self.records = []
        self.gain_table = np.zeros(channels, dtype=np.int64)
        self.offset_table = np.zeros(channels, dtype=np.int64)
        self.segment = None
        self.segments = []   # every restart of a run, for the transient search

    def set_entry(self, index, word):
        self.gain_table[index] = word & 0x7FFF
        offset = (word >> 16) & 0xFF
        self.offset_table[index] = offset - 256 if offset >= 128 else offset

    def restart(self, spectrum):
        cfg = spectrum.cfg
        c = min(cfg['fb_channel_log2'], 6)
        s = time_sum(cfg)
        code = min(cfg['fb_bits'], 2)  # 2 and 3 both select 2 bits
        self.segment = {'A': spectrum.number, 'enable': cfg['fb_enable'], 'c': c, 'S': s,
                        'code': code, 'bits': (8, 4, 2)[code], 'shift': cfg['fb_shift'],
                        'first_record': True, 'cfg': cfg, 'index': len(self.segments)}
        self.segments.append(self.segment)
        self.pending = []

    def end_segment(self):
        self.segment = None
        self.pending = []

    def process(self, spectrum, mask):
        seg = self.segment
        if not seg['enable']:
            return
        self.pending.append((spectrum, mask))
        if len(self.pending) < seg['S']:
            return
        spectra, self.pending = self.pending, []
        c, bits = seg['c'], seg['bits']
        outputs = self.channels >> c
        acc = np.zeros(outputs, dtype=np.int64)
        masked = 0
        for sp, mk in spectra:
            power = (sp.stokes[:, 0] + sp.stokes[:, 1]) * (~mk)
            masked += int(mk.sum())
            total = power.reshape(outputs, 1 << c).sum(axis=1)
            acc += total if c == 0 else (total + (1 << (c - 1))) >> c
        product = acc * self.gain_table[:outputs]
        sh = seg['shift']
        q = product if sh == 0 else (product + (1 << (sh - 1))) >> sh
        y = np.clip(q + self.offset_table[:outputs], 0, (1 << bits) - 1)
        payload = pack_values(y, bits)
        first = spectra[0][0]
        header = {
            'first_spectrum': first.number,
            'pps_count': first.tag['pps_count'],
            'sample_offset': first.tag['sample_offset'],
            'config_count': first.tag['config_count'],
            'flags': {
                'diode_on': first.tag['diode_on'],
                'zero_filled': any(sp.status['zero_filled'] for sp, _ in spectra),
                'diode_transition': any(sp.status['diode_transition'] for sp, _ in spectra),
                'fft_overflow': any(sp.status['fft_overflow'] for sp, _ in spectra),
                'saturation': any(sp.status['saturation_count'] for sp, _ in spectra),
                'restart': seg['first_record'],
            },
            'spectra': seg['S'],
            'format': ((seg['S'] - 1) << 8) | (c << 2) | seg['code'],
            'masked_channels': masked,
            'overflow_spectra': sum(bool(sp.status['fft_overflow']) for sp, _ in spectra),
            'saturation_count': sum(sp.status['saturation_count'] for sp, _ in spectra),
        }
        seg['first_record'] = False
        # the values also go to the transient search, whatever the DMA does with the record
        self.records.append({'kind': 'record', 'first_spectrum': first.number,
                             'header': header, 'payload': payload,
                             'start_spectrum': spectra[-1][0].number,
                             'end_spectrum': spectra[-1][0].number, 'run': first.run,
                             'values': y, 'segment': seg['index']})


def pack_values(values, bits):
    per_byte = 8 // bits
    per_beat = 128 // bits
    count = -(-len(values) // per_beat) * per_beat
    padded = np.zeros(count, dtype=np.int64)
    padded[:len(values)] = values
    groups = padded.reshape(-1, per_byte)
    shifts = np.arange(per_byte, dtype=np.int64) * bits
    return (groups << shifts).sum(axis=1).astype(np.uint8).tobytes()
