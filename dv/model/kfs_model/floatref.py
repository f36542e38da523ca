import numpy as np
from scipy.signal.windows import blackmanharris

TAPS = 4


def prototype(log2_points):
    points = 1 << log2_points
    length = TAPS * points
    n = np.arange(length, dtype=np.float64)
    return np.sinc((n - (length - 1) / 2.0) / points) * blackmanharris(length, sym=True)


def frames_of(samples, points):
    count = len(samples) // points
    return np.asarray(samples[:count * points], dtype=np.float64).reshape(count, points)


def pfb(frames, h):
    """frames: (spectra, N) real samples; returns (spectra - 3, N) filtered frames."""
    points = frames.shape[1]
    taps = h.reshape(TAPS, points)
    out = np.zeros((frames.shape[0] - TAPS + 1, points))
    for t in range(TAPS):
        out += taps[t] * frames[t:t + out.shape[0]]
    return out


def channels(frames_x, frames_y, h):
    """Complex channel voltages of both polarizations, (spectra - 3, N/2)."""
    points = frames_x.shape[1]
    vx = np.fft.fft(pfb(frames_x, h), axis=1)[:, :points // 2]
    vy = np.fft.fft(pfb(frames_y, h), axis=1)[:, :points // 2]
    return vx, vy


def stokes(vx, vy):
    xy = vx * np.conj(vy)
    return np.stack([np.abs(vx) ** 2, np.abs(vy) ** 2, xy.real, xy.imag], axis=-1)


def normalized_error_db(measured, reference):
    error = np.sum((measured - reference) ** 2)
    return 10.0 * np.log10(error / np.sum(reference ** 2))


def power_scale(log2_points, fft_shift, stokes_shift):
    """Gain of the fixed-point chain on channel powers: coefficients at 2^17,
    the PFB output shift of 8 bits, one bit per set schedule bit, the Stokes shift."""
    shifts = bin(fft_shift & ((1 << log2_points) - 1)).count('1')
    amplitude = 2.0 ** (17 - 8 - shifts)
    return amplitude ** 2 / 2.0 ** stokes_shift
