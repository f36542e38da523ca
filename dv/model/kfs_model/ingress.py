import numpy as np

from .common import LANES

LFSR_BITS = 31
LFSR_SEED = 19088743
TONE_TABLE = np.round(2047 * np.sin(2 * np.pi * (np.arange(256) + 0.5) / 1024)).astype(np.int64)


def lfsr_bytes(beats):
    """Low byte of each of the 16 LFSRs after every beat, as (beats, 16) signed."""
    total = LFSR_BITS + 8 * beats
    bits = np.zeros((16, total), dtype=np.uint8)
    for k in range(16):
        seed = (LFSR_SEED * (k + 1)) % (1 << LFSR_BITS)
        # bits[:, i] for i < 31 is the seed, oldest bit first (state bit 30 first)
        bits[k, :LFSR_BITS] = [(seed >> (LFSR_BITS - 1 - i)) & 1 for i in range(LFSR_BITS)]
    position = LFSR_BITS
    while position < total:
        # new bit = state[30] xor state[27], which are 31 and 28 bits back
        chunk = min(28, total - position)
        bits[:, position:position + chunk] = (bits[:, position - 31:position - 31 + chunk]
                                              ^ bits[:, position - 28:position - 28 + chunk])
        position += chunk
    newest = bits[:, LFSR_BITS:].reshape(16, beats, 8)
    weights = (1 << np.arange(7, -1, -1)).astype(np.int64)  # oldest of the 8 is bit 7
    value = (newest.astype(np.int64) * weights).sum(axis=2)
    return np.where(value >= 128, value - 256, value).T


def source_samples(beats, params_per_beat):
    """params_per_beat: (step, tone_amplitude, noise_amplitude) arrays over the run's beats."""
    step, tone_amp, noise_amp = (np.asarray(a, dtype=np.int64) for a in params_per_beat)
    base = np.concatenate([[0], np.cumsum(8 * step)[:-1]]) % (1 << 32)
    lanes = np.arange(LANES, dtype=np.int64)
    phase = (base[:, None] + lanes[None, :] * step[:, None]) % (1 << 32)
    i = phase >> 22
    j = np.where(i & 0x100, 255 - (i & 0xFF), i & 0xFF)
    tone = (tone_amp[:, None] * TONE_TABLE[j] + 1024) >> 11
    tone = np.where(i & 0x200, -tone, tone)
    u = lfsr_bytes(beats)
    out = []
    for pol in range(2):
        noise = (noise_amp[:, None] * u[:, 8 * pol:8 * pol + 8] + 64) >> 7
        out.append(np.clip(tone + noise, -128, 127))
    return out


def diode_states(spectra, loads):
    """loads: list of (spectrum, cfg) where the diode fields were loaded, ascending.
    Returns diode_on and diode_transition per spectrum of the run."""
    on = np.zeros(spectra, dtype=bool)
    settle_at = np.zeros(spectra, dtype=np.int64)
    for index, (first, cfg) in enumerate(loads):
        last = loads[index + 1][0] if index + 1 < len(loads) else spectra
        s = np.arange(first, last)
        settle_at[first:last] = cfg['diode_settle']
        period = cfg['diode_period']
        if cfg['diode_enable'] and period:
            on[first:last] = ((s - first) % period) < cfg['diode_on']
    transition = np.zeros(spectra, dtype=bool)
    previous = np.concatenate([[False], on[:-1]])
    for k in np.nonzero(on != previous)[0]:
        transition[k:k + 3 + settle_at[k]] = True
    return on, transition


def pattern_errors(x, y, valid, windows):
    """Pin beats that fail the alignment-pattern check. x, y: (beats, 8) signed pins,
    valid: {x_valid, y_valid} per beat, windows: (first beat, end beat) with the check
    enabled, each starting unlocked. Returns a sorted array of failing beats."""
    failing = []
    lane = np.arange(LANES, dtype=np.int64)
    for first, end in windows:
        for samples, bit in ((x, 2), (y, 1)):
            beats = first + np.nonzero(valid[first:end] & bit)[0]
            if len(beats) < 2:
                continue
            data = samples[beats].astype(np.int64) & 0xFF
            expect = (data[:-1, :1] + 8 + lane[None, :]) & 0xFF
            bad = (data[1:] != expect).any(axis=1)
            failing.append(beats[1:][bad])
    if not failing:
        return np.zeros(0, dtype=np.int64)
    return np.unique(np.concatenate(failing))
