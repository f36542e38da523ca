import copy

import numpy as np

from .common import LANES

# The stream is built in pieces of this many cycles, so a full-size case never
# holds its samples in float64.
PIECE_CYCLES = 1 << 18
RANDOM_KINDS = ('noise', 'dispersed')


class _Wave:
    """One draw of a component over the whole stream, taken in ascending pieces.
    A random component draws from its own generator, which starts where the
    case's generator stood when the component was reached, so the samples are
    those of a single draw over the whole stream."""

    def __init__(self, spec, samples, rng):
        self.kind = spec['kind']
        self.spec = spec
        self.samples = samples
        self.rng = rng
        self.first = int(spec.get('start_cycle', 0)) * LANES
        self.last = samples if spec.get('length_cycles') is None else min(
            samples, self.first + int(spec['length_cycles']) * LANES)
        self.blocks = {}
        if self.kind == 'dispersed':
            self._dispersed_setup()

    def piece(self, lo, hi):
        """Samples lo to hi - 1; pieces must come in ascending order."""
        kind, spec = self.kind, self.spec
        out = np.zeros(hi - lo)
        begin, end = max(self.first, lo), min(self.last, hi)
        window = slice(begin - lo, max(end, begin) - lo)
        n = np.arange(begin, max(end, begin), dtype=np.float64)
        if kind == 'noise':
            out[window] = self.rng.standard_normal(len(n)) * spec['rms']
        elif kind == 'tone':
            out[window] = spec['amplitude'] * np.cos(
                2 * np.pi * spec['frequency'] * n + spec.get('phase', 0.0))
        elif kind == 'square':
            period = spec['period_samples']
            phase = (n % period) < period / 2
            out[window] = np.where(phase, spec['amplitude'], -spec['amplitude'])
        elif kind == 'constant':
            out[window] = spec['value']
        elif kind == 'ramp':
            byte = n.astype(np.int64) % 256
            out[window] = np.where(byte >= 128, byte - 256, byte)
        elif kind == 'rfi':
            # pulsed strong tone, on for on_cycles out of every period_cycles
            index = np.arange(lo, hi)
            cycle = index // LANES
            active = ((cycle - spec['start_cycle']) % spec['period_cycles']) < spec['on_cycles']
            active &= (index >= self.first) & (index < self.last)
            out = np.where(active, spec['amplitude'] * np.cos(
                2 * np.pi * spec['frequency'] * index.astype(np.float64)), 0.0)
        elif kind == 'dispersed':
            self._dispersed_piece(out, lo, hi)
        else:
            raise ValueError('unknown ADC component %s' % kind)
        return out

    # DISPERSED PULSE
    def _dispersed_setup(self):
        """Each block of N samples is Gaussian noise shaped in the frequency domain,
        with power only in the output channels whose dispersed arrival covers the
        spectrum that the block feeds, and brought back by an inverse real FFT. A
        block is centred on its spectrum's four-frame PFB window, which starts 1.5
        frames before the sample 0 of a spectrum, so about four fifths of its energy
        lands in that spectrum and most of the rest in its two neighbours."""
        spec = self.spec
        self.points = spec['points']
        self.time_sum = spec['time_sum']
        self.arrival = spec['time'] + np.asarray(spec['delays'], dtype=np.int64)
        self.width = self.points // 2 // len(self.arrival)
        self.origin = spec['start_cycle'] * LANES - 3 * self.points // 2
        # E|X_k|^2 = N.rms^2 gives white noise of that rms when every bin is on
        self.scale = spec['rms'] * np.sqrt(self.points / 2)
        self.block_range = (int(self.arrival.min()) * self.time_sum,
                            (int(self.arrival.max()) + spec['width']) * self.time_sum)

    def _block(self, block):
        """Wave of one block, drawn the first time it is asked for, or None."""
        if block in self.blocks:
            return self.blocks[block]
        points, wave = self.points, None
        record = block // self.time_sum
        active = (record >= self.arrival) & (record < self.arrival + self.spec['width'])
        if active.any():
            spectrum = np.zeros(points // 2 + 1, dtype=np.complex128)
            bins = np.repeat(active, self.width)
            count = int(bins.sum())
            spectrum[:points // 2][bins] = self.scale * (self.rng.standard_normal(count)
                                                         + 1j * self.rng.standard_normal(count))
            wave = np.fft.irfft(spectrum, points)
        self.blocks[block] = wave
        return wave

    def _dispersed_piece(self, out, lo, hi):
        points, origin = self.points, self.origin
        low = max(self.block_range[0], (lo - origin) // points)
        high = min(self.block_range[1], -(-(hi - origin) // points))
        for block in range(low, high):
            first = origin + block * points
            if first + points <= 0 or first >= self.samples:
                continue
            wave = self._block(block)
            if wave is not None:
                begin, end = max(first, lo), min(first + points, hi)
                out[begin - lo:end - lo] = wave[begin - first:end - first]
        # a block that ends inside this piece is never asked for again
        for block in [b for b in self.blocks if origin + (b + 1) * points <= hi]:
            del self.blocks[block]


def _pieces(samples):
    step = PIECE_CYCLES * LANES
    return [(lo, min(lo + step, samples)) for lo in range(0, samples, step)]


def build_stream(description, cycles, seed):
    """Returns x, y as (cycles, 8) int8 and valid as (cycles,) uint8 {x_valid, y_valid}."""
    samples = cycles * LANES
    rng = np.random.default_rng(seed)
    components = description.get('components', [])

    # WAVES IN DRAW ORDER
    # one draw per polarization keeps the two independent unless shared
    draws = []
    for item in components:
        pols = item.get('pols', 'xy')
        gains = [(pol, item.get('gain_' + pol, 1.0)) for pol in pols]
        draws += [(item, gains)] if item.get('shared') else [(item, [gain]) for gain in gains]
    waves = []
    for index, (item, targets) in enumerate(draws):
        waves.append((_Wave(item, samples, copy.deepcopy(rng)), targets))
        later = [other['kind'] in RANDOM_KINDS for other, _ in draws[index + 1:]]
        if item['kind'] in RANDOM_KINDS and any(later):
            # move the case's generator past this draw
            skip = _Wave(item, samples, rng)
            for lo, hi in _pieces(samples):
                skip.piece(lo, hi)

    # SUM AND QUANTIZE PIECE BY PIECE
    lanes = {pol: np.zeros((cycles, LANES), dtype=np.int8) for pol in 'xy'}
    for lo, hi in _pieces(samples):
        signal = {'x': np.zeros(hi - lo), 'y': np.zeros(hi - lo)}
        for wave, targets in waves:
            values = wave.piece(lo, hi)
            for pol, gain in targets:
                signal[pol] += values * gain
        for pol in 'xy':
            quantized = np.clip(np.round(signal[pol]), -128, 127).astype(np.int8)
            lanes[pol][lo // LANES:hi // LANES] = quantized.reshape(-1, LANES)

    for item in description.get('corruptions', []):
        value = item['value'] - 256 if item['value'] >= 128 else item['value']
        lanes[item['pol']][item['cycle'], item['lane']] = value
    valid = np.full(cycles, 3, dtype=np.uint8)
    for drop in description.get('valid_drops', []):
        bit = 2 if drop['pol'] == 'x' else 1
        valid[drop['cycle']:drop['cycle'] + drop.get('length', 1)] &= ~np.uint8(bit) & 3
    return lanes['x'], lanes['y'], valid


def write_hex(path, x, y, valid):
    shifts = (np.arange(LANES, dtype=np.uint64) * np.uint64(8))
    with open(path, 'w') as f:
        for lo in range(0, len(valid), PIECE_CYCLES):
            hi = lo + PIECE_CYCLES
            xw = x[lo:hi].view(np.uint8).reshape(-1, LANES).astype(np.uint64)
            yw = y[lo:hi].view(np.uint8).reshape(-1, LANES).astype(np.uint64)
            xv = np.bitwise_or.reduce(xw << shifts, axis=1)
            yv = np.bitwise_or.reduce(yw << shifts, axis=1)
            f.write(''.join('%X %016X %016X\n' % (v, a, b)
                            for v, a, b in zip(valid[lo:hi], xv, yv)))
