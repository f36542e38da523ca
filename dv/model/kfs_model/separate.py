import numpy as np

DATA_MAX = 131071


def _half_rne(s):
    # s / 2 rounded half to even
    q = s >> 1
    odd = (s & 1) == 1
    return np.where(odd & ((q & 1) == 1), q + 1, q)


def separate(z_re, z_im):
    """z in natural bin order, (N,) or (spectra, N). Returns x_re, x_im, y_re, y_im for N/2 channels."""
    points = z_re.shape[-1]
    k = np.arange(points // 2)
    partner = (points - k) % points
    a, b = z_re[..., :points // 2], z_im[..., :points // 2]
    pa, pb = z_re[..., partner], z_im[..., partner]
    sums = (a + pa, b - pb, b + pb, pa - a)
    return tuple(np.clip(_half_rne(s), -DATA_MAX, DATA_MAX) for s in sums)
