import importlib.util
import os
import random

from . import regs

DEFAULT_SIZE_LOG2 = 10
FAULT_KINDS = ('aw_cycle', 'wlast_cycle', 'before_wlast', 'duplicate_idle', 'duplicate_busy',
               'exokay', 'bid', 'stray', 'stray_aw', 'slverr_exokay')


def case_seed(value):
    """KFS_CASE_SEED replaces every seed of a case, to run it on seeds CI never uses."""
    override = os.environ.get('KFS_CASE_SEED')
    return int(override) if override else value


class Scenario:
    """Helper handed to scenario(p) in dv/tests/cases/<name>.py."""

    def __init__(self):
        self.log2_points = DEFAULT_SIZE_LOG2
        self.seed_value = 1
        self.components = []
        self.valid_drops = []
        self.corruptions = []
        self.timeline = []
        self.pps_cycles = []
        self.host = {
            'ring0_base': 0x10000000, 'ring0_size': 0x100000,
            'ring1_base': 0x20000000, 'ring1_size': 0x100000,
            'tail_policy': 'follow',
        }
        self.axi = {'ready_low_percent': 40, 'max_latency': 768, 'error_burst': -1}
        self.run_cycles = None
        self.coefficients = 'default'
        self.setup_cycles = 0
        self.resets = []
        self.shadow = dict(regs.RESET_CFG)
        self.fb_entries = {}
        self.histogram_reads = []
        self.testbench = {}
        self.queue_readouts = 0

    # SIZE AND SEED
    def size(self, log2_points):
        self.log2_points = log2_points

    def seed(self, value):
        self.seed_value = case_seed(value)

    def draw(self, value):
        """Random generator for the case's own choices, reseeded like seed()."""
        return random.Random(case_seed(value))

    @property
    def reseeded(self):
        return 'KFS_CASE_SEED' in os.environ

    @property
    def points(self):
        return 1 << self.log2_points

    @property
    def frame_cycles(self):
        return self.points // 8

    # ADC STREAM
    def noise(self, rms, pols='xy', **extra):
        self.components.append(dict(kind='noise', rms=rms, pols=pols, **extra))

    def tone(self, frequency, amplitude, pols='xy', phase=0.0, **extra):
        self.components.append(dict(kind='tone', frequency=frequency, amplitude=amplitude,
                                    pols=pols, phase=phase, **extra))

    def square(self, amplitude, period_samples, pols='xy', **extra):
        self.components.append(dict(kind='square', amplitude=amplitude,
                                    period_samples=period_samples, pols=pols, **extra))

    def constant(self, value, pols='xy', **extra):
        self.components.append(dict(kind='constant', value=value, pols=pols, **extra))

    def rfi(self, frequency, amplitude, start_cycle, on_cycles, period_cycles, pols='xy', **extra):
        self.components.append(dict(kind='rfi', frequency=frequency, amplitude=amplitude,
                                    start_cycle=start_cycle, on_cycles=on_cycles,
                                    period_cycles=period_cycles, pols=pols, **extra))

    def dispersed_pulse(self, start_cycle, delays, time, width, rms, time_sum=1, pols='xy',
                        **extra):
        """Broadband burst that fills filterbank output channel o in time samples
        time + delays[o] to time + delays[o] + width - 1, with V = len(delays) output
        channels. Time sample 0 holds the time_sum spectra from the one whose sample 0
        is at start_cycle, and rms is that of white noise of the same power density.
        It is sized for the frame set by size(), so size() must come first."""
        self.components.append(dict(kind='dispersed', points=self.points,
                                    start_cycle=start_cycle,
                                    delays=[int(value) for value in delays], time=time,
                                    width=width, rms=rms, time_sum=time_sum, pols=pols,
                                    **extra))

    def ramp(self, start_cycle, length_cycles, pols='xy'):
        """Alignment ramp of the ADC capture block: sample n of a lane is n mod 256."""
        self.components.append(dict(kind='ramp', start_cycle=start_cycle,
                                    length_cycles=length_cycles, pols=pols))

    def corrupt(self, pol, cycle, lane, value):
        """Forces one byte of one pin beat, after every component is summed."""
        self.corruptions.append(dict(pol=pol, cycle=cycle, lane=lane, value=value))

    def drop_valid(self, pol, cycle, length=1):
        self.valid_drops.append(dict(pol=pol, cycle=cycle, length=length))

    def drop_valid_in_spectrum(self, pol, spectrum, beat, length=1, run=0):
        """Drops a lane valid from frame cycle beat of a spectrum of one run."""
        self.valid_drops.append(dict(pol=pol, spectrum=spectrum, beat=beat, length=length,
                                     run=run))

    # REGISTER TIMELINE
    def write(self, cycle, name_or_addr, data, error=False, strobe=None):
        """A write; error=True expects PSLVERR, strobe sets PSTRB (all ones otherwise)."""
        addr = regs.address(name_or_addr)
        self.timeline.append((cycle, 'W', addr, data) + regs.access_flags(error, strobe))

    def read(self, cycle, name_or_addr, expected=None, mask=0xFFFFFFFF, error=False):
        """expected=None lets the model fill in the value: a shadow register or
        COMMIT_SPECTRUM, the model's STATUS bits, IRQ_STATUS COMMIT_DONE and LATE_ARM,
        a table window index, or PFB_COEF and FB_GAIN data at the current index."""
        if expected is None:
            expected = ('model', regs.model_field(name_or_addr))
        self.timeline.append((cycle, 'R', regs.address(name_or_addr), expected, mask)
                             + regs.access_flags(error))

    def configure(self, cycle, **fields):
        """Shadow register writes by kfs_cfg_t field name."""
        for addr, data in regs.shadow_writes(fields, self.shadow):
            self.timeline.append((cycle, 'W', addr, data))

    def live(self, cycle, **fields):
        for addr, data in regs.live_writes(fields):
            self.timeline.append((cycle, 'W', addr, data))

    def fb_table(self, gain, offset=0, entries=None):
        """Loads every gain and offset entry before the run starts."""
        count = self.points // 2 if entries is None else entries
        for index in range(count):
            g = gain(index) if callable(gain) else gain
            f = offset(index) if callable(offset) else offset
            self.fb_entries[index] = (g & 0x7FFF) | ((f & 0xFF) << 16)

    def search_curve(self, cycle, values, count=None, first=0, error=False):
        """Loads delay curve entries from index first on through the SEARCH_CURVE
        window and then writes SEARCH_CURVE_COUNT (len(values) unless given; False
        writes none). Both are accepted only while the chain is stopped and idle,
        and the model gives PSLVERR otherwise; error=True states that the case
        expects it. Returns a cycle by which the writes have ended, from the
        model's estimate of a table access."""
        flags = regs.access_flags(error)
        for addr, data in regs.curve_load(values, first):
            extra = flags if addr == regs.REGISTERS['SEARCH_CURVE_DATA'] else ()
            self.timeline.append((cycle, 'W', addr, data) + extra)
        if count is not False:
            self.search_curve_count(cycle, len(values) if count is None else count, error)
        return cycle + (len(values) + 2) * (regs.TABLE_WAIT + 2)

    def search_curve_count(self, cycle, count, error=False):
        self.write(cycle, 'SEARCH_CURVE_COUNT', count, error=error)

    def read_queue(self, cycle, entries=None):
        """Reads CANDIDATE_LEVEL and then words 0 to 3 of some entries of the
        candidate queue, back to back from cycle; the last word of each pops it.
        With entries=None the model reads as many entries as the level it finds,
        as the host rule of the interface note asks. More entries than the level
        read the empty queue, which is a test of its own."""
        self.timeline.append(('queue', self._queue_name(), cycle, entries))

    def _queue_name(self):
        self.queue_readouts += 1
        return 'queue%d' % self.queue_readouts

    def start(self, cycle):
        for addr, data in regs.start_writes():
            self.timeline.append((cycle, 'W', addr, data))

    def start_on_pps(self, cycle):
        for addr, data in regs.start_pps_writes():
            self.timeline.append((cycle, 'W', addr, data))

    def read_pps(self, cycle, *names):
        """Reads the PPS latch, PPS_COUNT and STATUS, or only the registers named;
        the model fills in the values."""
        self.timeline += regs.pps_reads(cycle, names or None)

    def stop(self, cycle):
        for addr, data in regs.stop_writes():
            self.timeline.append((cycle, 'W', addr, data))

    def arm(self, cycle, spectrum, error=False, **fields):
        """Shadow writes, commit spectrum and arm, all from one cycle. error=True
        expects the shadow writes and the ARM to be refused."""
        self.timeline += regs.entries_for(cycle, 'arm', (spectrum,), {
            'packed': regs.shadow_writes(fields, dict(self.shadow) if error else self.shadow),
            'error': error})

    def at_spectrum(self, spectrum, offset, kind, *args, **fields):
        """Timeline entry placed offset cycles after the pin beat of sample 0 of a
        spectrum of run fields['run'] (default the first run). kind is 'W', 'R',
        'stop', 'pps_read', 'arm' (args: spectrum A), 'configure' or 'queue' (a queue
        readout as read_queue, with its entries field). 'W' and 'R' take the
        fields of write and read, and error=True expects PSLVERR."""
        args, fields = self._timed(kind, args, fields)
        self.timeline.append(('at_spectrum', spectrum, offset, kind, args, fields))

    def poll(self, name, spectrum, offset, bit, every=16, run=0):
        """Host poll: STATUS is read every some cycles from offset cycles after the
        pin beat of sample 0 of a spectrum, up to the first read in which the model
        finds the named STATUS bit clear. Every read is compared, and after_poll
        entries are placed from the last one."""
        if bit not in regs.STATUS_BITS:
            raise ValueError('unknown STATUS bit %s' % bit)
        self.timeline.append(('poll', name, spectrum, offset, regs.STATUS_BITS[bit], every, run))

    def after_poll(self, name, offset, kind, *args, **fields):
        """Timeline entry placed offset cycles after the last read of a poll, with
        the kinds and fields of at_spectrum."""
        args, fields = self._timed(kind, args, fields)
        fields.pop('run', None)
        self.timeline.append(('after_poll', name, offset, kind, args, fields))

    def _timed(self, kind, args, fields):
        if kind == 'queue':
            return (), {'run': fields.get('run', 0), 'name': self._queue_name(),
                        'entries': fields.get('entries')}
        if kind in ('W', 'R'):
            fields = dict(fields)
            flags = regs.access_flags(fields.pop('error', False), fields.pop('strobe', None))
            if kind == 'R' and len(args) == 1:
                args = tuple(args) + (None,)
            if kind == 'R' and len(args) == 2:
                args = tuple(args) + (0xFFFFFFFF,)
            args = tuple(args) + flags
        if kind in ('arm', 'configure'):
            # shadow values are tracked in timeline order
            fields = dict(fields)
            run = fields.pop('run', 0)
            error = fields.pop('error', False)
            # refused writes leave the shadows, so later writes compose from the old values
            packed = regs.shadow_writes(fields, dict(self.shadow) if error else self.shadow)
            fields = {'run': run, 'packed': packed, 'error': error}
        return args, fields

    def histogram(self, cycle, beats, read_cycle):
        """Starts a histogram program of some beats and reads all 512 bins later."""
        self.write(cycle - 4, 'HISTOGRAM_CYCLES', beats)
        self.write(cycle, 'HISTOGRAM_CONTROL', 1)
        self.histogram_reads.append(read_cycle)

    def pps(self, cycle):
        self.pps_cycles.append(cycle)

    def reset(self, cycle, length=16, access=None):
        """access: 'rise' or 'release' puts one APB write and read-back in the first
        cycle after rst_n rises or after the internal reset releases."""
        self.resets.append((cycle, length))
        earlier = self.testbench.get('reset_access')
        self.testbench['reset_access'] = ','.join(filter(None, [earlier, access or 'none']))

    def reset_response(self):
        """The AXI slave offers a write response from the cycle rst_n rises to the
        first cycle after the internal reset, which the block must not take."""
        self.testbench['axi_reset_response'] = 1

    # HOST AND AXI
    def ring(self, ring, base=None, size=None, tail_policy=None):
        if base is not None:
            self.host['ring%d_base' % ring] = base
        if size is not None:
            self.host['ring%d_size' % ring] = size
        if tail_policy is not None:
            self.host['tail_policy'] = tail_policy

    def list_records_before_reset(self):
        """Lists the records of the runs before the last reset as may, so that a
        case can reset with records on the bus."""
        self.host['list_before_reset'] = True

    def disable_rings(self):
        """Leaves both rings disabled, for runs that only feed the monitors."""
        self.host['rings_enabled'] = False

    def axi_slave(self, ready_low_percent=None, max_latency=None, error_burst=None,
                  min_latency=None, expect_peak=None):
        """Responses come min_latency to max_latency cycles after a burst's last beat.
        expect_peak fails the run unless that many bursts were outstanding at once."""
        if ready_low_percent is not None:
            self.axi['ready_low_percent'] = ready_low_percent
        if max_latency is not None:
            self.axi['max_latency'] = max_latency
        if error_burst is not None:
            self.axi['error_burst'] = error_burst
        if min_latency is not None:
            self.testbench['axi_min_latency'] = min_latency
        if expect_peak is not None:
            self.testbench['axi_expect_peak'] = expect_peak

    def axi_stall(self, spectrum, offset, length):
        """Holds AWREADY and WREADY low for length cycles from offset cycles after
        the pin beat of sample 0 of a spectrum of the first run."""
        self.host.setdefault('axi_stall', []).append((spectrum, offset, length))

    def axi_stray(self, spectrum, offset, aw=False):
        """Asks the AXI slave for a write response with no burst outstanding, from
        offset cycles after the pin beat of sample 0 of a spectrum of the first run.
        AWREADY is held low from then until every burst has its response, and the
        response follows a seeded 16 to 47 cycles later, its BRESP seeded for the
        first stray and stepping through the four values after it. With
        aw=True AWREADY is high in the response's cycle."""
        self.axi_fault(spectrum, offset, 'stray_aw' if aw else 'stray')

    def axi_fault_stall(self, cycles):
        """Holds AWREADY and WREADY low for some cycles after every fault, so a
        presented AW and the data of accepted bursts wait across the halt."""
        self.testbench['axi_fault_stall'] = cycles

    def axi_fault(self, spectrum, offset, kind, run=0):
        """Asks the AXI slave for one write response that breaks AXI4, from offset
        cycles after the pin beat of sample 0 of a spectrum of a run. The slave
        first holds AWREADY low until every burst has its response and waits a
        seeded 16 to 47 cycles, then gives the fault (see the testbench note):
        aw_cycle, wlast_cycle, before_wlast, duplicate_idle, duplicate_busy, exokay,
        bid, or the older stray and stray_aw. slverr_exokay skips the drain: the next
        response is a legal SLVERR and the one after it an EXOKAY."""
        if kind not in FAULT_KINDS:
            raise ValueError('unknown AXI fault %s' % kind)
        self.host.setdefault('axi_fault', []).append((spectrum, offset, kind, run))

    def judge_records_before_reset(self):
        """Records of the runs before the last reset get their must and may flags as
        in a case without a reset, and the DMA counters are compared in the cycles
        before that reset."""
        self.host['judge_before_reset'] = True

    def expect_setting_requests(self, count):
        """Fails the run unless count ring requests come from an IRQ_COUNT or
        IRQ_TIMEOUT write that finds records waiting."""
        self.testbench['irq_expect_setting_requests'] = count

    def expect_stops_filterbank_open(self, count):
        """Fails the run unless count stop pulses find a filterbank record open at
        the DMA input."""
        self.testbench['expect_stops_filterbank_open'] = count

    def expect_held_starts(self, count):
        """Fails the run unless count ring starts wait for held records, each with a
        record of the old geometry published after its enable write and after every
        tail write that comes before the start."""
        self.testbench['expect_held_starts'] = count

    def apb_on_time(self):
        """Fails the run when a scenario access starts later than its line's cycle or
        the cycle after the previous access, so every access lands in the cycle that
        the model gives it."""
        self.testbench['apb_on_time'] = 1

    def run(self, cycles):
        self.run_cycles = cycles

    def build(self):
        return {
            'log2_points': self.log2_points,
            'seed': self.seed_value,
            'adc': {'components': self.components, 'valid_drops': self.valid_drops,
                    'corruptions': self.corruptions},
            'timeline': list(self.timeline),
            'pps': list(self.pps_cycles),
            'resets': list(self.resets),
            'host': dict(self.host),
            'axi': dict(self.axi),
            'cycles': self.run_cycles,
            'coefficients': self.coefficients,
            'fb_table': dict(self.fb_entries),
            'setup_cycles': self.setup_cycles,
            'histogram_reads': list(self.histogram_reads),
            'testbench': dict(self.testbench),
        }


def case_path(name):
    here = os.path.dirname(os.path.abspath(__file__))
    return os.path.normpath(os.path.join(here, '..', '..', 'tests', 'cases', name + '.py'))


def load(name):
    spec = importlib.util.spec_from_file_location('kfs_case_' + name, case_path(name))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.scenario(Scenario())
