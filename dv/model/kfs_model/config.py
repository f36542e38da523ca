from . import sk_math

DEFAULT_FFT_SHIFT = 0x15554

DEFAULTS = {
    'fft_shift': DEFAULT_FFT_SHIFT,
    'stokes_shift': 17,
    'sk_m': 64,
    'sk_s2_shift': sk_math.s2_shift_min(64),
    'sk_t_lo': 0,
    'sk_t_hi': 65535,
    'integ_length': 1024,
    'fb_enable': 0,
    'fb_channel_log2': 0,
    'fb_time_sum': 1,
    'fb_bits': 0,
    'fb_shift': 0,
    'diode_enable': 0,
    'diode_period': 64,
    'diode_on': 32,
    'diode_settle': 0,
    'source_enable': 0,
    'source_tone_step': 0,
    'source_tone_amplitude': 0,
    'source_noise_amplitude': 0,
    'search_enable': 0,
    'search_widths': 8,
    'search_shift': 8,
    'search_groups': 4,
    'search_hold': 8,
    'search_k0': 0,
    'search_dk': 16,
    'search_threshold': 0x0800,
}


def make(**fields):
    cfg = dict(DEFAULTS)
    for name, value in fields.items():
        if name not in cfg:
            raise KeyError('no configuration field %s' % name)
        cfg[name] = value
    return cfg
