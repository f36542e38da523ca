import numpy as np

from . import fft, pfb, separate, stokes
from .common import Sizes


def front(log2_points, x_samples, y_samples, cfg, coefficients, keep_separated=False):
    """Bit-exact PFB to Stokes on sample vectors without control, for tests and targets.
    Returns per spectrum (from spectrum 3) the Stokes array, and optionally X and Y."""
    sizes = Sizes(log2_points)
    count = len(x_samples) // sizes.points
    fx = np.asarray(x_samples[:count * sizes.points], dtype=np.int64).reshape(count, -1)
    fy = np.asarray(y_samples[:count * sizes.points], dtype=np.int64).reshape(count, -1)
    px = pfb.filter_frames(fx, coefficients)
    py = pfb.filter_frames(fy, coefficients)
    powers, separated, overflow = [], [], []
    batch = max(1, (1 << 21) // sizes.points)
    bins = []
    for first in range(0, px.shape[0], batch):
        z_re, z_im, flags = fft.transform_batch(px[first:first + batch], py[first:first + batch],
                                                log2_points, cfg['fft_shift'])
        bins += [(z_re[i], z_im[i], flags[i]) for i in range(len(flags))]
    for z_re, z_im, saturated in bins:
        parts = separate.separate(z_re, z_im)
        values, _ = stokes.stokes(*parts, cfg['stokes_shift'])
        powers.append(values)
        overflow.append(saturated.any())
        if keep_separated:
            separated.append(parts)
    return np.array(powers), separated, np.array(overflow)
