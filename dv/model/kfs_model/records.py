import numpy as np

from .common import CHANNEL_BLOCKS, HEADER_BYTES

MAGIC = 0x4B46
VERSION = 1
TYPE_INTEGRATOR = 0
TYPE_FILTERBANK = 1

# kfs_header_t in declaration order, most significant field first
FLAG_FIELDS = [
    ('reserved', 10),
    ('restart', 1),
    ('saturation', 1),
    ('fft_overflow', 1),
    ('diode_transition', 1),
    ('zero_filled', 1),
    ('diode_on', 1),
]

HEADER_FIELDS = (
    [('block_word_%d' % c, 32) for c in reversed(range(CHANNEL_BLOCKS))]
    + [
        ('reserved_15', 32),
        ('reserved_14', 32),
        ('masked_channels', 32),
        ('spectra', 32),
        ('blanked_blocks', 32),
        ('flagged_blocks', 32),
        ('saturation_count', 32),
        ('overflow_spectra', 32),
        ('drop_count', 32),
        ('format', 16),
        ('config_count', 16),
        ('sample_offset', 32),
        ('pps_count', 32),
        ('flags', sum(width for _, width in FLAG_FIELDS)),
        ('first_spectrum_hi', 16),
        ('first_spectrum_lo', 32),
        ('length', 32),
        ('magic', 16),
        ('version', 8),
        ('record_type', 8),
    ]
)


def field_offsets():
    offsets = {}
    position = sum(width for _, width in HEADER_FIELDS)
    for name, width in HEADER_FIELDS:
        position -= width
        offsets[name] = (position, width)
    return offsets


OFFSETS = field_offsets()
HEADER_STRUCT_BITS = sum(width for _, width in HEADER_FIELDS)


def pack_flags(flags):
    value = 0
    position = sum(width for _, width in FLAG_FIELDS)
    for name, width in FLAG_FIELDS:
        position -= width
        value |= (int(flags.get(name, 0)) & ((1 << width) - 1)) << position
    return value


def block_word(blanked_blocks, diode_on_spectra):
    return ((int(blanked_blocks) & 0x7FFF) << 17) | (int(diode_on_spectra) & 0x1FFFF)


def pack_header(fields):
    """fields: dict of header values; first_spectrum and flags (dict) accepted."""
    values = dict(fields)
    if 'first_spectrum' in values:
        spectrum = int(values.pop('first_spectrum'))
        values['first_spectrum_lo'] = spectrum & 0xFFFFFFFF
        values['first_spectrum_hi'] = (spectrum >> 32) & 0xFFFF
    if isinstance(values.get('flags'), dict):
        values['flags'] = pack_flags(values['flags'])
    if 'block_words' in values:
        for c, word in enumerate(values.pop('block_words')):
            values['block_word_%d' % c] = word
    word = 0
    for name, value in values.items():
        position, width = OFFSETS[name]
        word |= (int(value) & ((1 << width) - 1)) << position
    return word.to_bytes(HEADER_BYTES, 'little')


def unpack_header(data):
    word = int.from_bytes(bytes(data[:HEADER_BYTES]), 'little')
    return {name: (word >> pos) & ((1 << width) - 1) for name, (pos, width) in OFFSETS.items()}


def integrator_payload(sums, flag_counts):
    """sums: (channels, 4) int64 XX, YY, Re XY, Im XY; flag_counts: (channels,)."""
    channels = sums.shape[0]
    out = np.zeros((channels, 18), dtype=np.uint8)
    for i in range(4):
        word = (sums[:, i].astype(np.int64) & 0xFFFFFFFF).astype(np.uint32)
        out[:, 4 * i:4 * i + 4] = word.view(np.uint8).reshape(channels, 4)
    flags = (flag_counts.astype(np.int64) & 0xFFFF).astype(np.uint16)
    out[:, 16:18] = flags.view(np.uint8).reshape(channels, 2)
    return out.tobytes()


def round_up16(length):
    return (length + 15) // 16 * 16


def make_record(record_type, header_fields, payload):
    length = HEADER_BYTES + len(payload)
    fields = dict(header_fields)
    fields.update(magic=MAGIC, version=VERSION, record_type=record_type, length=length)
    data = pack_header(fields) + payload
    data += bytes(round_up16(len(data)) - len(data))
    return data
