from . import config

# cycles from the APB access cycle to the pin beat that the command acts on
START_LATENCY = 1
STOP_LATENCY = 1
TABLE_AUTO_INCREMENT = True
TABLE_WAIT = 8  # upper estimate of a table access, wait states included

REGISTERS = {
    'ID': 0x0000,
    'BUILD': 0x0004,
    'CONTROL': 0x0008,
    'STATUS': 0x000C,
    'COMMIT_SPECTRUM_LO': 0x0010,
    'COMMIT_SPECTRUM_HI': 0x0014,
    'CONFIG_COUNT': 0x0018,
    'IRQ_STATUS': 0x0020,
    'IRQ_ENABLE': 0x0024,
    'FFT_OVERFLOW': 0x0028,
    'FFT_SHIFT': 0x0100,
    'STOKES_SHIFT': 0x0104,
    'SK_M': 0x0108,
    'SK_S2_SHIFT': 0x010C,
    'SK_T_LO': 0x0110,
    'SK_T_HI': 0x0114,
    'INTEG_LENGTH': 0x0118,
    'FB_CONTROL': 0x011C,
    'FB_TIME_SUM': 0x0120,
    'DIODE_CONTROL': 0x0124,
    'DIODE_PERIOD': 0x0128,
    'DIODE_ON': 0x012C,
    'SOURCE_CONTROL': 0x0130,
    'SOURCE_TONE_STEP': 0x0134,
    'SEARCH_CONTROL': 0x0138,
    'SEARCH_K0': 0x013C,
    'SEARCH_DK': 0x0140,
    'SEARCH_THRESHOLD': 0x0144,
    'INGRESS_CONTROL': 0x0200,
    'HISTOGRAM_CYCLES': 0x0204,
    'HISTOGRAM_CONTROL': 0x0208,
    'PPS_PERIOD': 0x0500,
    'PPS_TOLERANCE': 0x0504,
    'PPS_LATCH_SPECTRUM_LO': 0x0508,
    'PPS_LATCH_SPECTRUM_HI': 0x050C,
    'PPS_LATCH_OFFSET': 0x0510,
    'PPS_LATCH_COUNT': 0x0514,
    'PPS_COUNT': 0x0518,
    'PFB_COEF_INDEX': 0x0600,
    'PFB_COEF_DATA': 0x0604,
    'FB_GAIN_INDEX': 0x0608,
    'FB_GAIN_DATA': 0x060C,
    'HISTOGRAM_INDEX': 0x0610,
    'HISTOGRAM_DATA': 0x0614,
    'SEARCH_CURVE_INDEX': 0x0618,
    'SEARCH_CURVE_DATA': 0x061C,
    'SEARCH_STATUS': 0x0700,
    'SEARCH_CURVE_COUNT': 0x0704,
    'CANDIDATE_LEVEL': 0x0708,
    'CANDIDATE_DATA0': 0x0710,
    'CANDIDATE_DATA1': 0x0714,
    'CANDIDATE_DATA2': 0x0718,
    'CANDIDATE_DATA3': 0x071C,
}

RING_OFFSETS = ['CONTROL', 'BASE_LO', 'BASE_HI', 'SIZE', 'TAIL', 'HEAD', 'IRQ_COUNT',
                'IRQ_TIMEOUT']
for _ring, _base in ((0, 0x0300), (1, 0x0340)):
    for _index, _name in enumerate(RING_OFFSETS):
        REGISTERS['RING%d_%s' % (_ring, _name)] = _base + 4 * _index
# ring registers the model follows: field and the bits kept. Offsets (head and
# tail) are the testbench host's.
RING_FIELDS = {'CONTROL': ('enable', 0x1), 'BASE_LO': ('base_lo', 0xFFFFF000),
               'BASE_HI': ('base_hi', 0xFFFFFFFF), 'SIZE': ('size', 0xFFFFF000)}

STATISTICS = ['STAT_SPECTRA', 'STAT_PUBLISHED0', 'STAT_PUBLISHED1', 'STAT_DROPPED0',
              'STAT_DROPPED1', 'STAT_AXI_ERRORS', 'STAT_ZERO_FILLED', 'STAT_OVERRANGE',
              'STAT_PATTERN_ERRORS', 'STAT_PPS_MISSING', 'STAT_PPS_DOUBLED',
              'STAT_FFT_OVERFLOW', 'STAT_SATURATION', 'STAT_FLAGGED',
              'STAT_CANDIDATES_DROPPED']
for _index, _name in enumerate(STATISTICS):
    REGISTERS[_name] = 0x0400 + 4 * _index

# field: (register, lsb, width)
SHADOW_FIELDS = {
    'fft_shift': ('FFT_SHIFT', 0, 17),
    'stokes_shift': ('STOKES_SHIFT', 0, 5),
    'sk_m': ('SK_M', 0, 9),
    'sk_s2_shift': ('SK_S2_SHIFT', 0, 5),
    'sk_t_lo': ('SK_T_LO', 0, 16),
    'sk_t_hi': ('SK_T_HI', 0, 16),
    'integ_length': ('INTEG_LENGTH', 0, 17),
    'fb_enable': ('FB_CONTROL', 0, 1),
    'fb_channel_log2': ('FB_CONTROL', 4, 3),
    'fb_bits': ('FB_CONTROL', 8, 2),
    'fb_shift': ('FB_CONTROL', 16, 5),
    'fb_time_sum': ('FB_TIME_SUM', 0, 9),
    'diode_enable': ('DIODE_CONTROL', 0, 1),
    'diode_settle': ('DIODE_CONTROL', 8, 8),
    'diode_period': ('DIODE_PERIOD', 0, 16),
    'diode_on': ('DIODE_ON', 0, 16),
    'source_enable': ('SOURCE_CONTROL', 0, 1),
    'source_tone_amplitude': ('SOURCE_CONTROL', 8, 8),
    'source_noise_amplitude': ('SOURCE_CONTROL', 16, 8),
    'source_tone_step': ('SOURCE_TONE_STEP', 0, 32),
    'search_enable': ('SEARCH_CONTROL', 0, 1),
    'search_widths': ('SEARCH_CONTROL', 4, 4),
    'search_shift': ('SEARCH_CONTROL', 8, 4),
    'search_groups': ('SEARCH_CONTROL', 16, 5),
    'search_hold': ('SEARCH_CONTROL', 24, 8),
    'search_k0': ('SEARCH_K0', 0, 24),
    'search_dk': ('SEARCH_DK', 0, 16),
    'search_threshold': ('SEARCH_THRESHOLD', 0, 16),
}

LIVE_FIELDS = {
    'align_check_enable': ('INGRESS_CONTROL', 0, 1),
    'overrange_level': ('INGRESS_CONTROL', 8, 8),
    'histogram_cycles': ('HISTOGRAM_CYCLES', 0, 32),
}

CONTROL_BITS = {'start': 0, 'start_pps': 1, 'stop': 2, 'arm': 3, 'stats_clear': 8}
STATUS_BITS = {name: 1 << bit for bit, name in enumerate(
    ['RUN_ACTIVE', 'START_PENDING', 'PPS_START_ARMED', 'INGRESS_RUNNING', 'CHAIN_BUSY',
     'COMMIT_PENDING', 'COMMIT_ARMED', 'COMMIT_TAKEN', 'LATE_ARM', 'PPS_LOCKED', 'AXI_HALTED',
     'START_LOADING'])}
STATUS_LATE_ARM = STATUS_BITS['LATE_ARM']
IRQ_LATE_ARM = 1 << 3

TABLES = {'pfb': ('PFB_COEF_INDEX', 'PFB_COEF_DATA'), 'fb': ('FB_GAIN_INDEX', 'FB_GAIN_DATA'),
          'histogram': ('HISTOGRAM_INDEX', 'HISTOGRAM_DATA'),
          'curve': ('SEARCH_CURVE_INDEX', 'SEARCH_CURVE_DATA')}
TABLE_INDEX_MASK = 0xFFFFF
CURVE_COUNT_MASK = 0x1FFF
# registers whose reads the model fills in after the run, from the search
SEARCH_READS = ('SEARCH_STATUS', 'CANDIDATE_LEVEL', 'CANDIDATE_DATA0', 'CANDIDATE_DATA1',
                'CANDIDATE_DATA2', 'CANDIDATE_DATA3', 'STAT_CANDIDATES_DROPPED')

RESET_CFG = dict(config.DEFAULTS)
RESET_LIVE = {'align_check_enable': 0, 'overrange_level': 127, 'histogram_cycles': 65536}

_BY_ADDRESS = {addr: name for name, addr in REGISTERS.items()}


def address(name_or_addr):
    if isinstance(name_or_addr, int):
        return name_or_addr
    return REGISTERS[name_or_addr]


def _compose(register, values, fields):
    word = 0
    for field, (name, lsb, width) in fields.items():
        if name == register:
            word |= (int(values[field]) & ((1 << width) - 1)) << lsb
    return word


def name_of(addr):
    return _BY_ADDRESS.get(addr, '0x%04X' % addr)


def compose_shadow(register, shadow):
    """Readback of a shadow register from the kfs_cfg_t field values."""
    if register not in {r for r, _, _ in SHADOW_FIELDS.values()}:
        raise ValueError('%s is not a shadow register' % register)
    return _compose(register, shadow, SHADOW_FIELDS)


def model_field(name_or_addr):
    """Field name under which the model fills in a read of a register."""
    name = name_of(address(name_or_addr))
    if name == 'STATUS':
        return 'status'
    if name == 'IRQ_STATUS':
        return 'irq'
    if name in SEARCH_READS:
        return 'search:' + name
    return 'reg:' + name


def shadow_writes(fields, shadow):
    """Writes that set the given kfs_cfg_t fields; shadow is updated in place."""
    shadow.update(fields)
    registers = []
    for field in fields:
        register = SHADOW_FIELDS[field][0]
        if register not in registers:
            registers.append(register)
    return [(REGISTERS[r], _compose(r, shadow, SHADOW_FIELDS)) for r in registers]


def live_writes(fields, live=None):
    values = dict(RESET_LIVE) if live is None else live
    values.update(fields)
    registers = []
    for field in fields:
        register = LIVE_FIELDS[field][0]
        if register not in registers:
            registers.append(register)
    return [(REGISTERS[r], _compose(r, values, LIVE_FIELDS)) for r in registers]


def start_writes(on_pps=False):
    return [(REGISTERS['CONTROL'], 1 << CONTROL_BITS['start_pps' if on_pps else 'start'])]


def stop_writes():
    return [(REGISTERS['CONTROL'], 1 << CONTROL_BITS['stop'])]


def arm_writes(spectrum):
    return [(REGISTERS['COMMIT_SPECTRUM_LO'], spectrum & 0xFFFFFFFF),
            (REGISTERS['COMMIT_SPECTRUM_HI'], (spectrum >> 32) & 0xFFFF),
            (REGISTERS['CONTROL'], 1 << CONTROL_BITS['arm'])]


def start_pps_writes():
    return start_writes(on_pps=True)


# fields the model fills in at the access cycle
MODEL_READS = [('PPS_LATCH_SPECTRUM_LO', 'latch_lo'), ('PPS_LATCH_SPECTRUM_HI', 'latch_hi'),
               ('PPS_LATCH_OFFSET', 'latch_offset'), ('PPS_LATCH_COUNT', 'latch_count'),
               ('PPS_COUNT', 'pps_count'), ('STATUS', 'status')]


def pps_reads(cycle, names=None):
    return [(cycle, 'R', REGISTERS[name], ('model', field), 0xFFFFFFFF)
            for name, field in MODEL_READS if names is None or name in names]


def ring_writes(ring, base, size, enable=True):
    prefix = 'RING%d_' % ring
    return [(REGISTERS[prefix + 'BASE_LO'], base & 0xFFFFF000),
            (REGISTERS[prefix + 'BASE_HI'], base >> 32),
            (REGISTERS[prefix + 'SIZE'], size & 0xFFFFF000),
            (REGISTERS[prefix + 'TAIL'], 0),
            (REGISTERS[prefix + 'CONTROL'], int(enable))]


def pps_writes(period, tolerance):
    return [(REGISTERS['PPS_PERIOD'], period), (REGISTERS['PPS_TOLERANCE'], tolerance)]


def table_load(table, values):
    """Timeline entries at cycle 0 that load a table from index 0 upwards; values is
    a list of (index, word) in write order, streamed with the auto-increment."""
    index_register, data_register = TABLES[table]
    entries = []
    expected = None
    for index, word in values:
        if index != expected:
            entries.append((0, 'W', REGISTERS[index_register], index))
        entries.append((0, 'W', REGISTERS[data_register], word & 0xFFFFFFFF))
        expected = index + 1
    return entries


def table_of(addr):
    """(table, 'index' or 'data') of a window register, or None."""
    name = _BY_ADDRESS.get(addr)
    for table, (index_register, data_register) in TABLES.items():
        if name == index_register:
            return table, 'index'
        if name == data_register:
            return table, 'data'
    return None


def table_entries(table, points):
    """Entries of a table window: 2N coefficients, N/2 gains, 512 histogram bins,
    N/32 delay curve entries."""
    return {'pfb': 2 * points, 'fb': points // 2, 'histogram': 512, 'curve': points // 32}[table]


def histogram_reads(cycle, counts):
    """Index write and 512 reads of the histogram window, X first."""
    entries = [(cycle, 'W', REGISTERS['HISTOGRAM_INDEX'], 0)]
    for pol in range(2):
        for value in counts[pol]:
            entries.append((cycle, 'R', REGISTERS['HISTOGRAM_DATA'], int(value), 0xFFFFFFFF))
    return entries


def curve_load(values, first=0):
    """Index write and data writes that load delay curve entries from first on."""
    return [(REGISTERS['SEARCH_CURVE_INDEX'], first)] + \
        [(REGISTERS['SEARCH_CURVE_DATA'], int(value) & 0xFFFF) for value in values]


def queue_reads(cycle, name, entries):
    """CANDIDATE_LEVEL and then words 0 to 3 of some entries, all filled in by the
    model. The level read carries the readout's name, so the model can size a
    readout to the level it finds."""
    out = [(cycle, 'R', REGISTERS['CANDIDATE_LEVEL'],
            ('model', 'search:CANDIDATE_LEVEL', 'queue', name), 0xFFFFFFFF)]
    for _ in range(entries):
        for word in range(4):
            register = 'CANDIDATE_DATA%d' % word
            out.append((cycle, 'R', REGISTERS[register], ('model', 'search:' + register),
                        0xFFFFFFFF))
    return out


def access_flags(error=False, strobe=None):
    """Trailing fields of a timeline access: E expects PSLVERR, S<hex> sets PSTRB."""
    flags = ('E',) if error else ()
    if strobe is not None and strobe != 0xF:
        flags += ('S%X' % strobe,)
    return flags


def is_start(addr, data):
    return addr == REGISTERS['CONTROL'] and (data >> CONTROL_BITS['start']) & 1


def access_wait(entry):
    if entry[2] in (REGISTERS['PFB_COEF_DATA'], REGISTERS['FB_GAIN_DATA'],
                    REGISTERS['HISTOGRAM_DATA'], REGISTERS['SEARCH_CURVE_DATA']):
        return TABLE_WAIT
    return 0


def entries_for(cycle, what, args, fields):
    if what == 'W':
        return [(cycle, 'W', address(args[0]), args[1]) + tuple(args[2:])]
    if what == 'R':
        if args[1] is None:
            args = (args[0], ('model', model_field(args[0]))) + tuple(args[2:])
        return [(cycle, 'R', address(args[0])) + tuple(args[1:])]
    if what == 'stop':
        return [(cycle, 'W', a, d) for a, d in stop_writes()]
    if what == 'pps_read':
        return pps_reads(cycle)
    if what in ('arm', 'configure'):
        # a refused arm refuses its shadow writes too, never the commit spectrum
        flags = access_flags(fields.get('error', False))
        out = [(cycle, 'W', a, d) + flags for a, d in fields['packed']]
        if what == 'arm':
            spectrum_lo, spectrum_hi, control = arm_writes(args[0])
            out += [(cycle, 'W') + spectrum_lo, (cycle, 'W') + spectrum_hi,
                    (cycle, 'W') + control + flags]
        return out
    raise ValueError(what)


def decode(addr, data):
    name = _BY_ADDRESS.get(addr)
    if name is None:
        return []
    if name == 'CONTROL':
        commands = [c for c in ('start', 'start_pps', 'stop', 'arm')
                    if (data >> CONTROL_BITS[c]) & 1]
        if len(commands) > 1:
            return []
        clear = [('stats_clear',)] if (data >> CONTROL_BITS['stats_clear']) & 1 else []
        return clear + [(command,) for command in commands]
    if name == 'COMMIT_SPECTRUM_LO':
        return [('commit_spectrum', 'lo', data)]
    if name == 'COMMIT_SPECTRUM_HI':
        return [('commit_spectrum', 'hi', data & 0xFFFF)]
    if name == 'HISTOGRAM_CONTROL':
        return [('histogram_start',)] if data & 1 else []
    if name == 'PPS_PERIOD':
        return [('pps_period', data)]
    if name == 'PPS_TOLERANCE':
        return [('pps_tolerance', data & 0xFFFF)]
    if name == 'SEARCH_CURVE_COUNT':
        return [('curve_count', data & CURVE_COUNT_MASK)]
    if name.startswith('RING') and name[6:] in RING_FIELDS:
        field, mask = RING_FIELDS[name[6:]]
        return [('ring', int(name[4]), field, data & mask)]
    for table, (index_register, data_register) in TABLES.items():
        if name == index_register:
            return [('table_index', table, data & TABLE_INDEX_MASK)]
        if name == data_register:
            return [('table_data', table, data)]
    out = []
    for field, (register, lsb, width) in SHADOW_FIELDS.items():
        if register == name:
            out.append(('shadow', field, (data >> lsb) & ((1 << width) - 1)))
    for field, (register, lsb, width) in LIVE_FIELDS.items():
        if register == name:
            out.append(('live', field, (data >> lsb) & ((1 << width) - 1)))
    return out
