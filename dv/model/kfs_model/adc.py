import numpy as np

from .common import LANES


def _component(kind, spec, cycles, rng):
    samples = cycles * LANES
    n = np.arange(samples, dtype=np.float64)
    out = np.zeros(samples)
    first = int(spec.get('start_cycle', 0)) * LANES
    last = samples if spec.get('length_cycles') is None else min(
        samples, first + int(spec['length_cycles']) * LANES)
    window = slice(first, last)
    if kind == 'noise':
        out[window] = rng.standard_normal(last - first) * spec['rms']
    elif kind == 'tone':
        out[window] = spec['amplitude'] * np.cos(
            2 * np.pi * spec['frequency'] * n[window] + spec.get('phase', 0.0))
    elif kind == 'square':
        period = spec['period_samples']
        phase = (n[window] % period) < period / 2
        out[window] = np.where(phase, spec['amplitude'], -spec['amplitude'])
    elif kind == 'constant':
        out[window] = spec['value']
    elif kind == 'ramp':
        byte = n[window].astype(np.int64) % 256
        out[window] = np.where(byte >= 128, byte - 256, byte)
    elif kind == 'rfi':
        # pulsed strong tone, on for on_cycles out of every period_cycles
        cycle = np.arange(samples) // LANES
        active = ((cycle - spec['start_cycle']) % spec['period_cycles']) < spec['on_cycles']
        active &= (np.arange(samples) >= first) & (np.arange(samples) < last)
        out = np.where(active, spec['amplitude'] * np.cos(2 * np.pi * spec['frequency'] * n), 0.0)
    elif kind == 'dispersed':
        out = _dispersed(spec, samples, rng)
    else:
        raise ValueError('unknown ADC component %s' % kind)
    return out


def _dispersed(spec, samples, rng):
    """Each block of N samples is Gaussian noise shaped in the frequency domain, with
    power only in the output channels whose dispersed arrival covers the spectrum
    that the block feeds, and brought back by an inverse real FFT. A block is
    centred on its spectrum's four-frame PFB window, which starts 1.5 frames
    before the sample 0 of a spectrum, so about four fifths of its energy lands in
    that spectrum and most of the rest in its two neighbours."""
    points = spec['points']
    time_sum = spec['time_sum']
    arrival = spec['time'] + np.asarray(spec['delays'], dtype=np.int64)
    outputs = len(arrival)
    width = points // 2 // outputs
    origin = spec['start_cycle'] * LANES - 3 * points // 2
    # E|X_k|^2 = N.rms^2 gives white noise of that rms when every bin is on
    scale = spec['rms'] * np.sqrt(points / 2)
    out = np.zeros(samples)
    for block in range(arrival.min() * time_sum, (arrival.max() + spec['width']) * time_sum):
        first = origin + block * points
        if first + points <= 0 or first >= samples:
            continue
        record = block // time_sum
        active = (record >= arrival) & (record < arrival + spec['width'])
        if not active.any():
            continue
        spectrum = np.zeros(points // 2 + 1, dtype=np.complex128)
        bins = np.repeat(active, width)
        spectrum[:points // 2][bins] = scale * (rng.standard_normal(int(bins.sum()))
                                                 + 1j * rng.standard_normal(int(bins.sum())))
        wave = np.fft.irfft(spectrum, points)
        lo, hi = max(first, 0), min(first + points, samples)
        out[lo:hi] = wave[lo - first:hi - first]
    return out


def build_stream(description, cycles, seed):
    """Returns x, y as (cycles, 8) int8 and valid as (cycles,) uint8 {x_valid, y_valid}."""
    rng = np.random.default_rng(seed)
    signal = {'x': np.zeros(cycles * LANES), 'y': np.zeros(cycles * LANES)}
    for item in description.get('components', []):
        kind = item['kind']
        # one draw per polarization keeps the two independent unless shared
        if item.get('shared'):
            wave = _component(kind, item, cycles, rng)
            for pol in item.get('pols', 'xy'):
                signal[pol] += wave * item.get('gain_' + pol, 1.0)
        else:
            for pol in item.get('pols', 'xy'):
                signal[pol] += _component(kind, item, cycles, rng) * item.get('gain_' + pol, 1.0)
    lanes = {}
    for pol in 'xy':
        quantized = np.clip(np.round(signal[pol]), -128, 127).astype(np.int8)
        lanes[pol] = quantized.reshape(cycles, LANES)
    for item in description.get('corruptions', []):
        value = item['value'] - 256 if item['value'] >= 128 else item['value']
        lanes[item['pol']][item['cycle'], item['lane']] = value
    valid = np.full(cycles, 3, dtype=np.uint8)
    for drop in description.get('valid_drops', []):
        bit = 2 if drop['pol'] == 'x' else 1
        valid[drop['cycle']:drop['cycle'] + drop.get('length', 1)] &= ~np.uint8(bit) & 3
    return lanes['x'], lanes['y'], valid


def write_hex(path, x, y, valid):
    xw = x.view(np.uint8).reshape(-1, LANES).astype(np.uint64)
    yw = y.view(np.uint8).reshape(-1, LANES).astype(np.uint64)
    shifts = (np.arange(LANES, dtype=np.uint64) * np.uint64(8))
    xv = np.bitwise_or.reduce(xw << shifts, axis=1)
    yv = np.bitwise_or.reduce(yw << shifts, axis=1)
    with open(path, 'w') as f:
        f.write(''.join('%X %016X %016X\n' % (v, a, b) for v, a, b in zip(valid, xv, yv)))
