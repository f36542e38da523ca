import numpy as np

from . import pps, regs
from .tables import Windows

PPS_TOLERANCE = 2
PPS_FIRST = 100
PFB_WARM_UP = 3
# ingress_ctrl_running stays high this many cycles after the pin beat that ends a run
INGRESS_TAIL = 7
SK_FILTERBANK_LATENCY = 14
# The filterbank loads a new count on the restart frame_start beat at its input,
# so filterbank_ctrl_config_count shows it from the next cycle, and the commit
# completes in that cycle.
FILTERBANK_LOAD_DELAY = 1
# first idle cycle after the last pin beat of a run of warm-up spectra only
WARM_UP_DRAIN = 9
# drain past the filterbank input: a record completes, a record stays open, filterbank off
FILTERBANK_TAIL_RECORD = 15
FILTERBANK_TAIL_OPEN = 9
FILTERBANK_TAIL_OFF = 6
RING_RESET = {'enable': 0, 'base_lo': 0, 'base_hi': 0, 'size': 0}

STATUS_RUN_ACTIVE = 1 << 0
STATUS_START_PENDING = 1 << 1
STATUS_INGRESS_RUNNING = 1 << 3
STATUS_CHAIN_BUSY = 1 << 4
STATUS_PPS_START_ARMED = 1 << 2
STATUS_COMMIT_PENDING = 1 << 5
STATUS_COMMIT_ARMED = 1 << 6
STATUS_COMMIT_TAKEN = 1 << 7
STATUS_LATE_ARM = 1 << 8
STATUS_PPS_LOCKED = 1 << 9
STATUS_AXI_HALTED = 1 << 10
STATUS_START_LOADING = 1 << 11
STATUS_MODEL_MASK = (STATUS_RUN_ACTIVE | STATUS_PPS_START_ARMED | STATUS_COMMIT_PENDING
                     | STATUS_COMMIT_ARMED | STATUS_COMMIT_TAKEN | STATUS_LATE_ARM
                     | STATUS_PPS_LOCKED | STATUS_AXI_HALTED | STATUS_START_LOADING)
# STATUS reads of a poll, at most
POLL_READS = 64
IRQ_COMMIT_DONE = 1 << 2
IRQ_LATE_ARM = 1 << 3
IRQ_PPS_MISSING = 1 << 4
IRQ_PPS_DOUBLED = 1 << 5
IRQ_PPS_ACCEPTED = 1 << 6
IRQ_AXI_ERROR = 1 << 7
IRQ_MODEL_MASK = IRQ_COMMIT_DONE | IRQ_LATE_ARM | IRQ_PPS_MISSING | IRQ_PPS_DOUBLED \
    | IRQ_PPS_ACCEPTED


class Plan:
    pass


class Unsure(ValueError):
    pass


class Commit:
    """One accepted ARM, from its access to its completion, cancel or reset."""

    def __init__(self, access, spectrum, cfg):
        self.access = access
        self.spectrum = spectrum
        self.cfg = cfg
        self.run = None      # run that takes it
        self.take = None     # decision cycle of spectrum A in that run
        self.count = None    # config count of spectrum A
        self.cancel = None   # access cycle of the STOP that cancels it
        self.reset = None    # cycle of a reset that ends it

    def done_window(self, sizes):
        """First and last cycle in which the commit can complete, None while untaken."""
        if self.take is None or self.cancel is not None or self.reset is not None:
            return None
        from .chain import sk_latency
        frame = sizes.frame_cycles
        start = self.run['start']
        first = max(self.spectrum, PFB_WARM_UP)
        end = self.run.get('end_beat')
        if end is None or start + first * frame < end:
            arrive = start + first * frame + sk_latency(sizes) + SK_FILTERBANK_LATENCY
            return arrive + FILTERBANK_LOAD_DELAY, arrive + FILTERBANK_LOAD_DELAY
        # the run ended before spectrum A left the PFB, so the chain going idle completes it
        idle = self.run['idle']
        return idle, idle

    def pending_in(self, cycle, sizes):
        """COMMIT_PENDING in a cycle: True, False, or Unsure raised."""
        if cycle <= self.access:
            return False
        if self.reset is not None and cycle >= self.reset:
            return False
        if self.cancel is not None and cycle > self.cancel:
            return False
        if self.take is None or cycle <= self.take:
            return True
        low, high = self.done_window(sizes)
        if cycle <= low:
            return True
        if cycle > high:
            return False
        raise Unsure('cycle %d meets the completion of the commit armed in cycle %d '
                     '(cycles %d to %d)' % (cycle, self.access, low, high))

    def status_in(self, cycle, sizes):
        if not self.pending_in(cycle, sizes):
            return 0
        if self.take is None or cycle <= self.take:
            return STATUS_COMMIT_PENDING | STATUS_COMMIT_ARMED
        return STATUS_COMMIT_PENDING | STATUS_COMMIT_TAKEN


def pps_period(sizes):
    # a period that is no multiple of the frame keeps the latched offsets moving
    return 20 * sizes.frame_cycles + 7


def setup_entries(case, sizes, with_pps=True):
    """Writes that open every scenario and follow every reset: PPS checker,
    PFB coefficients, filterbank gains and both rings."""
    entries = []
    if with_pps:
        entries += [(0, 'W', a, d) for a, d in regs.pps_writes(pps_period(sizes), PPS_TOLERANCE)]
    if case['coefficients'] == 'default':
        from .chain import default_coefficients
        values = default_coefficients(sizes.log2_points)
        import gen_coefficients
        order = gen_coefficients.write_order(sizes.log2_points)
        entries += regs.table_load('pfb', [(i, int(values[i]) & 0x3FFFF) for i in order])
    if case.get('fb_table'):
        entries += regs.table_load('fb', sorted(case['fb_table'].items()))
    host = case['host']
    for ring in (0, 1):
        if host.get('rings_enabled', True):
            entries += [(0, 'W', a, d) for a, d in regs.ring_writes(
                ring, host['ring%d_base' % ring], host['ring%d_size' % ring])]
    return entries


def schedule(entries):
    """Access cycle of every entry; each starts at its cycle or after the previous one."""
    free = 0
    out = []
    for entry in entries:
        begin = max(entry[0], free)
        wait = regs.access_wait(entry)
        access = begin + 1 + wait
        free = access + 1
        out.append((access, entry))
    return out


def setup_length(entries):
    return schedule(entries)[-1][0] + 1 if entries else 0


def filterbank_tail(run):
    """Drain of a stopped run past the filterbank input, set by the filterbank
    settings with which its last spectrum was made."""
    from .backend import time_sum
    last = run['spectra'] - 1
    first, _, cfg = [config for config in run['configs'] if config[0] <= last][-1]
    if not cfg['fb_enable']:
        return FILTERBANK_TAIL_OFF
    # time sums begin at the first spectrum that reaches the filterbank with this count
    restart = max(first, PFB_WARM_UP)
    if (last - restart + 1) % time_sum(cfg) == 0:
        return FILTERBANK_TAIL_RECORD
    return FILTERBANK_TAIL_OPEN


def first_idle(end, spectra, sizes, tail):
    """First idle cycle after a stopped run of some spectra whose last pin beat is
    end-1. A run of warm-up spectra only sends nothing past the PFB, and a longer
    one drains to the filterbank input and then for the filterbank tail."""
    from .chain import sk_latency
    if spectra <= PFB_WARM_UP:
        return end - 1 + WARM_UP_DRAIN
    return end - 1 + sk_latency(sizes) + SK_FILTERBANK_LATENCY + tail


def pps_start_edge(checker, access, idle):
    """Edge that starts a run for a START_PPS access: the first accepted edge from
    access+1 on that finds the chain idle in its cycle and the one before. idle is
    the first idle cycle after the previous run, or None."""
    edge = checker.first_accepted(access + 1)
    while edge is not None and idle is not None and edge - 1 < idle:
        edge = checker.first_accepted(edge + 1)
    return edge


def start_after(access, idle):
    """Pin beat of sample 0 for a START with access cycle access, and whether it is
    held: the start pulse comes in the cycle after the first idle cycle at or after
    the access."""
    if idle is None or access >= idle:
        return access + regs.START_LATENCY, False
    return idle + regs.START_LATENCY, True


def start_beats(scheduled, checker, sizes, idles):
    """Pin beat of sample 0 of every run, from the START and START_PPS writes. idles
    gives the first idle cycle after a stopped run by run index, and a run not in it
    is taken to drain with the longest filterbank tail."""
    frame = sizes.frame_cycles
    beats = []
    waiting = None
    held = None   # the waiting start is a START held until this idle cycle
    idle = None   # first idle cycle after the last stopped run
    for access, entry in scheduled:
        if entry[1] != 'W' or 'E' in entry[4:]:
            continue
        if waiting is not None and access > waiting:
            waiting = held = None
        for kind, *_ in regs.decode(entry[2], entry[3]):
            if kind == 'start':
                beat, is_held = start_after(access, idle)
                beats.append(beat)
                if is_held:
                    waiting, held = beat, idle
                idle = None
            elif kind == 'start_pps':
                waiting = pps_start_edge(checker, access, idle)
                if waiting is not None:
                    beats.append(waiting)
                    idle = None
            elif kind == 'stop':
                if held is not None and waiting - 1 <= access <= waiting:
                    raise ValueError('STOP in cycle %d meets the start of run %d, held until '
                                     'cycle %d' % (access, len(beats) - 1, waiting))
                # a STOP in the cycle of the edge wins
                if waiting is not None and access <= waiting:
                    beats.pop()
                    waiting = None
                    if held is not None:
                        # the stopped run still drains
                        idle, held = held, None
                elif beats and idle is None:
                    last = (access + regs.STOP_LATENCY - beats[-1]) // frame
                    end = beats[-1] + (last + 1) * frame
                    idle = idles.get(len(beats) - 1)
                    if idle is None:
                        idle = first_idle(end, last + 1, sizes, FILTERBANK_TAIL_RECORD)
    return beats


def build_checker(scheduled, pins, resets, end):
    settings = []
    for access, entry in scheduled:
        if entry[1] != 'W':
            continue
        for kind, *payload in regs.decode(entry[2], entry[3]):
            if kind == 'pps_period':
                settings.append((access, 'period', payload[0]))
            elif kind == 'pps_tolerance':
                settings.append((access, 'tolerance', payload[0]))
    return pps.PpsChecker(pins, settings, resets, end)


def queue_readouts(case):
    """Entries of every queue readout of a case by name, None where the model sizes
    the readout to the level it finds."""
    out = {}
    for item in case['timeline']:
        if item[0] == 'queue':
            out[item[1]] = item[3]
        elif item[0] in ('at_spectrum', 'after_poll') and item[-3] == 'queue':
            out[item[-1]['name']] = item[-1]['entries']
    return out


def queue_count(case, name, entries):
    if entries is not None:
        return entries
    return case.get('queue_counts', {}).get(name, 0)


def timed_entries(case, cycle, what, args, fields):
    if what == 'queue':
        return regs.queue_reads(cycle, fields['name'],
                                queue_count(case, fields['name'], fields['entries']))
    return regs.entries_for(cycle, what, args, fields)


def resolve(case, entries, sizes, pins, resets, end, idles, polls, offset=0):
    """Places at_spectrum entries from the start beats of the runs, and the reads of
    each poll, as many as polls gives for it (POLL_READS while unknown)."""
    frame = sizes.frame_cycles
    # queue readouts at a cycle, sized by the case or by the level the model finds
    entries = sorted(entries + [read for item in case['timeline'] if item[0] == 'queue'
                                for read in regs.queue_reads(item[2] + offset, item[1],
                                                             queue_count(case, item[1], item[3]))],
                     key=lambda e: e[0])
    extra = []
    for _ in range(4):
        merged = sorted(entries + extra, key=lambda e: e[0])
        scheduled = schedule(merged)
        starts = start_beats(scheduled, build_checker(scheduled, pins, resets, end), sizes,
                             idles)
        new = []
        last_reads = {}
        for item in case['timeline']:
            if item[0] == 'poll':
                _, name, spectrum, offset, bit, every, run = item
                if run >= len(starts):
                    continue
                first = starts[run] + spectrum * frame + offset
                count = polls.get(name, POLL_READS)
                new += [(first + k * every, 'R', regs.REGISTERS['STATUS'],
                         ('model', 'status', name, bit), 0xFFFFFFFF) for k in range(count)]
                if name in polls:
                    last_reads[name] = first + (count - 1) * every
            if item[0] != 'at_spectrum':
                continue
            _, spectrum, offset, what, args, fields = item
            run = fields.get('run', 0)
            if run >= len(starts):
                continue
            new += timed_entries(case, starts[run] + spectrum * frame + offset, what, args,
                                 fields)
        # entries after a poll wait until its length is known
        for item in case['timeline']:
            if item[0] == 'after_poll' and item[1] in last_reads:
                _, name, offset, what, args, fields = item
                new += timed_entries(case, last_reads[name] + offset, what, args, fields)
        if new == extra:
            break
        extra = new
    return sorted(entries + extra, key=lambda e: e[0])


def pps_pins(case, offset, cycles, sizes):
    if case['pps']:
        return sorted(cycle + offset for cycle in case['pps'])
    return list(range(PPS_FIRST, cycles, pps_period(sizes)))


def resolve_faults(case, starts, resets, sizes):
    """AXI faults in cycles: request, latest and kind. The first fault after a reset
    (or the beginning) halts the DMA until the next reset, and later ones meet a
    halted DMA."""
    from .dma import fault_latest
    latency = case['axi']['max_latency']
    faults = []
    for spectrum, offset, kind, run in case['host'].get('axi_fault', []):
        if run >= len(starts):
            continue
        request = starts[run] + spectrum * sizes.frame_cycles + offset
        # an SLVERR before the fault gives an error event of its own
        faults.append({'request': request, 'latest': fault_latest(request, latency),
                       'kind': kind, 'halts': False,
                       'events': 2 if kind == 'slverr_exokay' else 1})
    faults.sort(key=lambda fault: fault['request'])
    bounds = sorted(cycle for cycle, _ in resets)
    for fault in faults:
        for cycle in bounds:
            if fault['request'] < cycle <= fault['latest']:
                raise ValueError('AXI fault requested in cycle %d may meet the reset in cycle %d'
                                 % (fault['request'], cycle))
        segment = max([cycle for cycle in bounds if cycle <= fault['request']], default=-1)
        fault['halts'] = not any(other['halts'] and other['request'] > segment
                                 for other in faults)
    return faults


def plan(case, sizes):
    """Register timeline and runs of a case. Commands are placed from the start beats
    of the runs, and those depend on the drain of the runs before, which needs their
    settings, so the plan is repeated until the drains it assumed are the ones it
    finds. The length of every poll is settled the same way."""
    idles = {}
    polls = {}
    for _ in range(6):
        result = _plan(case, sizes, idles, polls)
        found = {run['index']: run['idle'] for run in result.runs if 'idle' in run}
        # a poll ends with its first read that finds the bit clear
        lengths = {}
        for name, seen in result.polls.items():
            if False not in seen:
                raise ValueError('poll %s finds its STATUS bit set in all %d reads'
                                 % (name, len(seen)))
            lengths[name] = seen.index(False) + 1
        if found == idles and lengths == polls:
            return result
        idles, polls = found, lengths
    raise ValueError('run starts or polls do not settle: %s %s' % (idles, polls))


def _plan(case, sizes, idles, polls):
    frame = sizes.frame_cycles
    setup = setup_entries(case, sizes)
    offset = max(setup_length(setup) + 256, case.get('setup_cycles', 0))
    body = [(e[0] + offset,) + tuple(e[1:]) for e in case['timeline']
            if not isinstance(e[0], str)]
    resets = [(cycle + offset, length) for cycle, length in case['resets']]
    for cycle, length in resets:
        # registers are back at their defaults and RAM contents are not relied on
        after = setup_entries(case, sizes)
        body += [(cycle + length + 16,) + tuple(e[1:]) for e in after]
    cycles = case['cycles'] + offset
    pins = pps_pins(case, offset, cycles, sizes)
    # the checker runs past the end, so decisions just after it are seen too
    horizon = cycles + 4 * pps_period(sizes)
    entries = resolve(case, sorted(setup + body, key=lambda e: e[0]), sizes, pins, resets,
                      horizon, idles, polls, offset)
    scheduled = schedule(entries)
    checker = build_checker(scheduled, pins, resets, horizon)

    result = Plan()
    result.faults = resolve_faults(case, start_beats(scheduled, checker, sizes, idles),
                                   resets, sizes)
    halts = [(fault['request'], fault['latest']) for fault in result.faults if fault['halts']]
    # an error response's cycle is only estimated, so AXI_ERROR is then left unread
    axi_error_known = case['axi'].get('error_burst', -1) < 0
    result.runs = []
    result.offset = offset
    result.events = []
    result.resets = resets
    result.align_changes = []
    result.commits = []
    result.late_arms = []
    result.irq_clears = []
    result.stats_clears = []
    result.held = []   # STARTs held while the chain drains
    result.polls = {}   # poll name: whether each of its reads found the bit set
    # enable writes and stops: (access, ring, geometry as (base, size), or None for a stop)
    result.ring_changes = []
    rings = [dict(RING_RESET) for _ in (0, 1)]
    shadow = dict(regs.RESET_CFG)
    live = dict(regs.RESET_LIVE)
    windows = Windows(sizes.points)
    state = {'commit_spectrum': 0, 'config_count': 0, 'commit': None, 'running': None,
             'waiting': None, 'curve_count': 0}
    result.irq_reads = []   # IRQ_STATUS reads that the model fills in: timeline index, mask
    late_changes = [(0, False)]   # STATUS.LATE_ARM from the cycle given

    def close(run, last):
        run['spectra'] = last + 1
        result.runs.append(run)

    def open_commit():
        """The accepted commit that is not yet taken by a run, if any."""
        commit = state['commit']
        if commit is None or commit.run is not None or commit.cancel is not None:
            return None
        return commit

    def begin_run(access, beat):
        state['config_count'] = (state['config_count'] + 1) & 0xFFFF
        configs = [(0, state['config_count'], dict(shadow))]
        run = {
            'index': len(result.runs), 'start': beat, 'configs': configs,
            'start_access': access,
            'coefficients': _coefficients(windows.ram['pfb'], sizes),
            'fb_table': dict(windows.ram['fb']),
            'curve': dict(windows.ram['curve']),
            'curve_count': state['curve_count'],
            'overrange_level': live['overrange_level'],
            'after_reset': bool(result.resets) and any(cycle < access for cycle, _ in resets)}
        commit = open_commit()
        if commit is not None:
            commit.run = run
            commit.take = beat + 1 + commit.spectrum * frame
            if commit.spectrum == 0:
                # taken at the start, and the count still rises by one only
                configs[0] = (0, state['config_count'], commit.cfg)
            else:
                state['config_count'] = (state['config_count'] + 1) & 0xFFFF
                configs.append((commit.spectrum, state['config_count'], commit.cfg))
            commit.count = state['config_count']
        state['running'] = run
        result.events.append(('start', access, beat))

    def all_runs():
        runs = list(result.runs)
        if state['running'] is not None and state['running'] not in runs:
            runs.append(state['running'])
        return runs

    def active(run, cycle):
        # RUN_ACTIVE from the start pulse until the cycle after the STOP access
        if run['start'] > cycle or run.get('reset_cycle', cycle + 1) <= cycle:
            return False
        return run.get('stop_access') is None or run['stop_access'] >= cycle

    def commit_pending(cycle):
        return any(c.pending_in(cycle, sizes) for c in result.commits)

    def count_of(run, spectrum):
        return [count for first, count, _ in run['configs'] if first <= spectrum][-1]

    def start_loading_end(run, cycle):
        """Last cycle c in which START_LOADING of a run is set, as far as the run is
        known in a cycle. It clears once spectrum 3 reaches the filterbank, whatever
        count it carries, or for a run of warm-up spectra only, once the chain is idle,
        because either count has then moved."""
        from .chain import sk_latency
        warm_up_end = run['start'] + PFB_WARM_UP * frame
        end = run.get('end_beat')
        if end is None and cycle < warm_up_end:
            # not stopped yet, and both ends lie after this cycle
            return cycle
        if end is None or end > warm_up_end:
            return warm_up_end + sk_latency(sizes) + SK_FILTERBANK_LATENCY \
                + FILTERBANK_LOAD_DELAY
        return run['idle']

    def start_loading_in(cycle):
        """STATUS.START_LOADING in a cycle. It is set by the start pulse and shows from
        the cycle after it."""
        runs = [run for run in all_runs() if run['start'] < cycle]
        if not runs:
            return False
        run = max(runs, key=lambda item: item['start'])
        if any(run['start'] < reset <= cycle for reset, _ in resets):
            return False
        return cycle <= start_loading_end(run, cycle)

    def start_pulse_in(cycle):
        return any(run['start'] == cycle for run in all_runs())

    def late_arm_in(cycle):
        return [value for first, value in late_changes if first <= cycle][-1]

    def halted_in(cycle):
        """STATUS.AXI_HALTED: set from the cycle after the halting fault until a reset."""
        for request, latest in halts:
            if request >= cycle or any(request < reset <= cycle for reset, _ in resets):
                continue
            if latest < cycle:
                return True
            raise Unsure('read in cycle %d meets the AXI fault asked for in cycle %d, given by '
                         'cycle %d' % (cycle, request, latest))
        return False

    def irq_bits(access):
        """IRQ_STATUS bits COMMIT_DONE and LATE_ARM in cycle access."""
        value = 0
        after_reset = max([cycle + length + pps.RESET_RELEASE for cycle, length in resets
                           if cycle < access], default=-1)
        for bit, events in ((IRQ_COMMIT_DONE, done_events(access)),
                            (IRQ_LATE_ARM, [(a, a) for a in result.late_arms]),
                            (IRQ_PPS_MISSING, [(c, c) for c in checker.missing]),
                            (IRQ_PPS_DOUBLED, [(c, c) for c in checker.doubled]),
                            (IRQ_PPS_ACCEPTED, [(c, c) for c, _ in checker.accepted]),
                            (IRQ_AXI_ERROR, halts if axi_error_known else [])):
            events = [(low, high) for low, high in events if low > after_reset]
            clears = [c for c, data in result.irq_clears if data & bit and c < access]
            last_clear = max(clears, default=-1)
            # an event in the cycle of a clear wins
            for low, high in events:
                if low >= access or high < last_clear:
                    continue
                if high < access and low >= last_clear:
                    value |= bit
                else:
                    raise Unsure('IRQ_STATUS read in cycle %d meets an event in cycles %d to %d'
                                 % (access, low, high))
        return value

    def done_events(access):
        out = []
        for commit in result.commits:
            window = commit.done_window(sizes)
            if window is not None and window[0] < access:
                out.append(window)
        return out

    def config_count_read(access):
        """CONFIG_COUNT in its access cycle: the count of the newest spectrum that the
        ingress decided before it, and in the upper half the count that the
        filterbank loaded last, from the cycle after the frame_start of a spectrum
        past the PFB warm-up reached it."""
        from .chain import sk_latency
        runs = [run for run in all_runs() if run['start'] < access
                and run.get('reset_cycle', access + 1) > access]
        after_reset = max([cycle for cycle, _ in resets if cycle < access], default=-1)
        runs = [run for run in runs if run['start'] > after_reset]
        if runs and runs[-1]['start'] + 1 >= access:
            raise Unsure('CONFIG_COUNT read in cycle %d meets the start of a run' % access)

        def count_of(run, spectrum):
            return [count for first, count, _ in run['configs'] if first <= spectrum][-1]

        def last_spectrum(run):
            return run['spectra'] - 1 if run.get('end_beat') is not None else None

        def decided(run, latency):
            """Newest spectrum of a run whose cycle start + latency + s.N/8 lies before access."""
            newest = (access - 1 - run['start'] - latency) // frame
            last = last_spectrum(run)
            return newest if last is None else min(newest, last)

        ingress = count_of(runs[-1], decided(runs[-1], 1)) if runs else 0
        filterbank = 0
        arrive = sk_latency(sizes) + SK_FILTERBANK_LATENCY + FILTERBANK_LOAD_DELAY - 1
        for run in runs:
            newest = decided(run, arrive)
            if newest >= PFB_WARM_UP:
                filterbank = count_of(run, newest)
        return ingress | (filterbank << 16)

    def held_status(access):
        """START_PENDING, RUN_ACTIVE, INGRESS_RUNNING and CHAIN_BUSY in a cycle, from the
        held STARTs: value and mask. A held START waits from the cycle after its access
        to the first idle cycle i, and the start pulse comes in i+1."""
        value = 0
        mask = STATUS_START_PENDING | STATUS_RUN_ACTIVE
        for held in result.held:
            a, beat, end = held['access'], held['beat'], held['end']
            cancel = held.get('cancel')
            if access <= a:
                continue
            if cancel is not None:
                # a STOP cancels the waiting start from the cycle after its access
                if access <= cancel:
                    value |= STATUS_START_PENDING
                continue
            idle = beat - 1
            if access < idle:
                value |= STATUS_START_PENDING
            elif access <= beat:
                # the spec does not say whether START_PENDING still shows in i and i+1
                mask &= ~STATUS_START_PENDING

            # The ingress runs until the old run's last frame has left it, and the
            # chain is busy from then to i, because nothing enters before the start.
            # The cycle in which INGRESS_RUNNING falls is left open.
            last_beat = end - 1
            if access < idle and access <= last_beat + INGRESS_TAIL:
                mask |= STATUS_INGRESS_RUNNING
                value |= STATUS_INGRESS_RUNNING
            elif access < idle and access >= last_beat + WARM_UP_DRAIN:
                mask |= STATUS_INGRESS_RUNNING | STATUS_CHAIN_BUSY
                value |= STATUS_CHAIN_BUSY
            elif access == idle:
                mask |= STATUS_INGRESS_RUNNING | STATUS_CHAIN_BUSY
        return value, mask

    def model_read(access, field):
        """Expected value and mask of a read in access cycle access."""
        if field == 'reg:CONFIG_COUNT':
            return config_count_read(access), 0xFFFFFFFF
        if field == 'reg:SEARCH_CURVE_COUNT':
            return state['curve_count'], 0xFFFFFFFF
        if field.startswith('reg:'):
            name = field[4:]
            if name == 'COMMIT_SPECTRUM_LO':
                return state['commit_spectrum'] & 0xFFFFFFFF, 0xFFFFFFFF
            if name == 'COMMIT_SPECTRUM_HI':
                return (state['commit_spectrum'] >> 32) & 0xFFFF, 0xFFFFFFFF
            return regs.compose_shadow(name, shadow), 0xFFFFFFFF
        if field == 'irq':
            return irq_bits(access), IRQ_MODEL_MASK | (IRQ_AXI_ERROR if axi_error_known else 0)
        if field == 'pps_count':
            return checker.count_at(access), 0xFFFFFFFF
        if field == 'status':
            waiting = state['waiting']
            armed = waiting is not None and 'held' not in waiting \
                and waiting['access'] < access < waiting['beat']
            running = any(active(run, access) for run in all_runs())
            value = int(running) | (int(armed) << 2) | (int(checker.locked_at(access)) << 9)
            for commit in result.commits:
                value |= commit.status_in(access, sizes)
            if late_arm_in(access):
                value |= STATUS_LATE_ARM
            if halted_in(access):
                value |= STATUS_AXI_HALTED
            if start_loading_in(access):
                value |= STATUS_START_LOADING
            held_value, held_mask = held_status(access)
            mask = STATUS_MODEL_MASK & ~STATUS_RUN_ACTIVE | held_mask
            return value | held_value, mask

        found = checker.last_accepted(access)
        if found is None:
            # nothing latched since reset
            return 0, 0
        edge, count = found
        if field == 'latch_count':
            return count, 0xFFFFFFFF
        runs = [run for run in all_runs() if run['start'] <= edge
                and run.get('reset_cycle', edge + 1) > edge]
        valid = bool(runs) and (runs[-1]['start'] == edge or active(runs[-1], edge))
        spectrum = position = 0
        if valid:
            k = edge - runs[-1]['start']
            spectrum, position = k // frame, 8 * (k % frame)
        # position of a latch without a run is not checked
        if field == 'latch_lo':
            return spectrum & 0xFFFFFFFF, 0xFFFFFFFF if valid else 0
        if field == 'latch_hi':
            return ((spectrum >> 32) & 0xFFFF) | (int(valid) << 31), \
                0x8000FFFF if valid else 0x80000000
        if field == 'latch_offset':
            return position, 0xFFFFFFFF if valid else 0
        raise ValueError(field)

    def table_running_check(access, table, write):
        """An access that the case lets through while the unit would refuse it, or
        that the model cannot follow, stops the model."""
        running = state['running']
        if running is not None and running.get('end_beat') is not None \
                and access > running['idle']:
            running = None
        if running is None:
            return
        name = regs.name_of(regs.REGISTERS[regs.TABLES[table][1]])
        if table == 'pfb':
            raise ValueError('%s access in cycle %d while the chain runs: the PFB refuses it, '
                             'so the case must expect PSLVERR' % (name, access))
        if table == 'fb' and write and any(cfg['fb_enable'] for _, _, cfg in running['configs']):
            raise ValueError('%s write in cycle %d during a run with the filterbank enabled '
                             'is not modelled' % (name, access))

    def table_read(access, entry):
        """A read of a window register with its expected value filled in or checked,
        and the index moved on after a data read without error."""
        table, part = regs.table_of(entry[2])
        expected, mask, flags = entry[3], entry[4], tuple(entry[5:])
        name = regs.name_of(entry[2])
        if part == 'index':
            value = windows.index[table]
        elif windows.refuses(table, False):
            # refused by index, read data undefined
            return tuple(entry[:3]) + (0, 0, 'E') + tuple(f for f in flags if f != 'E')
        elif 'E' in flags:
            # refused because the unit is busy, which the case decides
            return entry
        else:
            table_running_check(access, table, False)
            value = windows.read(table)
        if isinstance(expected, tuple):
            if value is None:
                raise ValueError('read of %s in cycle %d: the model does not know the value '
                                 'at this index' % (name, access))
            return tuple(entry[:3]) + (value, mask) + flags
        if value is not None and (value ^ expected) & mask:
            raise ValueError('read of %s in cycle %d expects 0x%X, the model gives 0x%X'
                             % (name, access, expected & mask, value & mask))
        return entry

    def stopped_idle(access):
        """STATUS bits 0 to 4 all clear in an access cycle: no run active, no start
        waiting, the ingress idle and CHAIN_BUSY low."""
        waiting = state['waiting']
        if waiting is not None and 'held' in waiting and access >= waiting['beat'] - 1:
            raise Unsure('access in cycle %d meets the start of a held START, where '
                         'START_PENDING is left open' % access)
        if waiting is not None:
            return False
        if any(active(run, access) for run in all_runs()):
            return False
        running = state['running']
        return running is None or (running.get('end_beat') is not None
                                   and access >= running['idle'])

    def refusal(access, entry, decoded):
        """PSLVERR that the model gives a write, or None where the case decides it."""
        kinds = [item[0] for item in decoded]
        flags = entry[4:]
        strobe = any(flag.startswith('S') for flag in flags)
        if 'shadow' in kinds:
            return strobe or commit_pending(access)
        if 'arm' in kinds:
            if strobe or commit_pending(access):
                return True
            # refused from the start pulse until the start's parameter set is loaded
            if start_pulse_in(access) or start_loading_in(access):
                result.events.append(('arm refused', access, 'start loading'))
                return True
            return False
        if 'table_data' in kinds and windows.refuses(decoded[0][1], True):
            return True
        if 'ring' in kinds and decoded[0][2] in ('base_lo', 'base_hi', 'size'):
            # the geometry never changes while the enable bit is set
            return True if rings[decoded[0][1]]['enable'] else None
        if 'curve_count' in kinds or ('table_data' in kinds and decoded[0][1] == 'curve'):
            # the curve and its count change only while the chain is stopped and idle
            return strobe or not stopped_idle(access)
        if regs.name_of(entry[2]) == 'CONTROL':
            # one command per write, and a refused write drops its STATS_CLEAR too
            if bin(entry[3] & 0xF).count('1') > 1:
                return True
            if ('start' in kinds or 'start_pps' in kinds) and (
                    state['waiting'] is not None
                    or any(active(run, access) for run in all_runs())):
                return True
        return None

    reset_queue = sorted(resets)
    timeline = []
    for access, entry in scheduled:
        waiting = state['waiting']
        # a STOP in the cycle of the edge that would start the run wins
        is_stop = entry[1] == 'W' and 'E' not in entry[4:] \
            and ('stop',) in regs.decode(entry[2], entry[3])
        stop_first = waiting is not None and access == waiting['beat'] and is_stop
        if waiting is not None and 'held' in waiting and is_stop \
                and waiting['beat'] - 1 <= access <= waiting['beat']:
            raise Unsure('STOP in cycle %d meets the start pulse of a held START in cycle %d'
                         % (access, waiting['beat']))
        if waiting is not None and access >= waiting['beat'] and not stop_first:
            state['waiting'] = None
            begin_run(waiting['access'], waiting['beat'])
        while reset_queue and reset_queue[0][0] < access:
            cycle, _ = reset_queue.pop(0)
            running = state['running']
            if running is not None and running.get('end_beat') is None:
                close(running, max(0, (cycle - running['start']) // frame - 1))
                running['reset'] = True
            if running is not None:
                running['reset_cycle'] = cycle
            # a commit that completed before the reset keeps its completion
            for commit in result.commits:
                if commit.reset is not None or commit.cancel is not None:
                    continue
                window = commit.done_window(sizes)
                if window is not None and window[1] < cycle:
                    continue
                if window is not None and window[0] < cycle:
                    raise Unsure('reset in cycle %d meets the completion of the commit armed '
                                 'in cycle %d' % (cycle, commit.access))
                commit.reset = cycle
            late_changes.append((cycle, False))
            state.update(running=None, waiting=None, commit=None, commit_spectrum=0,
                         config_count=0, curve_count=0)
            shadow = dict(regs.RESET_CFG)
            live = dict(regs.RESET_LIVE)
            windows.reset()
            for ring, setting in enumerate(rings):
                if setting['enable']:
                    result.ring_changes.append((cycle, ring, None))
                setting.update(RING_RESET)
            result.align_changes.append((cycle, 0))
            result.events.append(('reset', cycle))
        if entry[1] == 'R' and regs.table_of(entry[2]) is not None:
            timeline.append(table_read(access, entry))
            continue
        if entry[1] == 'R' and isinstance(entry[3], tuple) and entry[3][1].startswith('search:'):
            # filled in once the search has run
            timeline.append(entry)
            continue
        if entry[1] == 'R' and isinstance(entry[3], tuple):
            if entry[3][1] == 'irq':
                result.irq_reads.append((len(timeline), entry[4]))
            value, mask = model_read(access, entry[3][1])
            if len(entry[3]) > 2:
                name, bit = entry[3][2:]
                if not mask & bit:
                    raise ValueError('poll %s reads STATUS in cycle %d, where the model does '
                                     'not give its bit' % (name, access))
                result.polls.setdefault(name, []).append(bool(value & bit))
            entry = (entry[0], 'R', entry[2], value, mask & entry[4]) + tuple(entry[5:])
        if entry[1] != 'W':
            timeline.append(entry)
            continue
        decoded = regs.decode(entry[2], entry[3])
        refused = refusal(access, entry, decoded)
        if refused is not None:
            if 'E' in entry[4:] and not refused:
                raise ValueError('the case expects PSLVERR on %s in cycle %d, the model '
                                 'accepts it' % (regs.name_of(entry[2]), access))
            flags = tuple(flag for flag in entry[4:] if flag != 'E')
            entry = tuple(entry[:4]) + (('E',) if refused else ()) + flags
        timeline.append(entry)
        if 'E' in entry[4:] or any(flag.startswith('S') for flag in entry[4:]):
            # a refused access changes nothing
            if refused:
                result.events.append(('refused', access, regs.name_of(entry[2])))
            continue
        running = state['running']
        if running is not None and running.get('end_beat') is not None \
                and access > running['idle']:
            state['running'] = running = None
        if regs.name_of(entry[2]) == 'IRQ_STATUS':
            result.irq_clears.append((access, entry[3]))
        for kind, *payload in decoded:
            if kind == 'shadow':
                shadow[payload[0]] = payload[1]
            elif kind == 'live':
                live[payload[0]] = payload[1]
                if payload[0] == 'align_check_enable':
                    result.align_changes.append((access, payload[1]))
            elif kind == 'histogram_start':
                if running is not None:
                    running.setdefault('histograms', []).append(
                        (access, live['histogram_cycles']))
            elif kind == 'table_index':
                windows.set_index(payload[0], payload[1])
            elif kind == 'curve_count':
                state['curve_count'] = payload[0]
            elif kind == 'ring':
                ring, field, value = payload
                setting = rings[ring]
                if field == 'enable' and value != setting['enable']:
                    base = setting['base_lo'] | (setting['base_hi'] << 32)
                    result.ring_changes.append(
                        (access, ring, (base, setting['size']) if value else None))
                setting[field] = value
            elif kind == 'table_data':
                table_running_check(access, payload[0], True)
                windows.write(payload[0], payload[1])
            elif kind == 'commit_spectrum':
                half, value = payload
                spectrum = state['commit_spectrum']
                if half == 'lo':
                    spectrum = (spectrum & ~0xFFFFFFFF) | value
                else:
                    spectrum = (spectrum & 0xFFFFFFFF) | (value << 32)
                state['commit_spectrum'] = spectrum
            elif kind == 'stats_clear':
                if any(run['start'] < access for run in all_runs()
                       if run.get('reset_cycle', access + 1) > access):
                    raise ValueError('STATS_CLEAR in cycle %d after a run: the model clears '
                                     'only the PPS counters' % access)
                result.stats_clears.append(access)
            elif kind == 'start':
                if (running is not None and running.get('end_beat') is None) \
                        or state['waiting'] is not None:
                    result.events.append(('start refused', access))
                    continue
                idle = running['idle'] if running is not None else None
                beat, is_held = start_after(access, idle)
                if not is_held:
                    begin_run(access, beat)
                    continue
                # held until the chain is idle
                held = {'access': access, 'beat': beat, 'end': running['end_beat']}
                result.held.append(held)
                state['waiting'] = {'access': access, 'beat': beat, 'held': held}
                result.events.append(('start held', access, beat))
            elif kind == 'start_pps':
                # stopped means no run active, so a run may still drain
                if (running is not None and running.get('end_beat') is None) \
                        or state['waiting'] is not None or not checker.period_in(access):
                    result.events.append(('start on PPS refused', access))
                    continue
                idle = running['idle'] if running is not None else None
                beat = pps_start_edge(checker, access, idle)
                if beat is None or beat >= cycles:
                    result.events.append(('start on PPS never taken', access))
                    continue
                state['waiting'] = {'access': access, 'beat': beat}
                result.events.append(('start on PPS armed', access, beat))
            elif kind == 'stop':
                if state['waiting'] is not None:
                    if 'held' in state['waiting']:
                        state['waiting']['held']['cancel'] = access
                        result.events.append(('held start cancelled', access))
                    else:
                        result.events.append(('start on PPS cancelled', access))
                    state['waiting'] = None
                # an untaken commit is cancelled, and a take in the STOP's cycle wins
                commit = state['commit']
                if commit is not None and commit.cancel is None and commit.reset is None \
                        and commit.access < access \
                        and (commit.take is None or access < commit.take):
                    commit.cancel = access
                    if commit.run is not None:
                        configs = commit.run['configs']
                        if configs[-1][:2] == (commit.spectrum, commit.count) \
                                and commit.spectrum > 0:
                            configs.pop()
                            state['config_count'] = (state['config_count'] - 1) & 0xFFFF
                        elif commit.spectrum == 0:
                            raise ValueError('STOP in cycle %d meets a commit at spectrum 0 '
                                             'of a run that has begun' % access)
                    result.events.append(('commit cancelled', access, commit.spectrum))
                if running is None or running.get('end_beat') is not None:
                    continue
                beat = access + regs.STOP_LATENCY
                last = max(0, (beat - running['start']) // frame)
                running['end_beat'] = running['start'] + (last + 1) * frame
                running['stop_access'] = access
                close(running, last)
                running['idle'] = first_idle(running['end_beat'], running['spectra'], sizes,
                                             filterbank_tail(running))
                result.events.append(('stop', access, last))
            elif kind == 'arm':
                cfg = dict(shadow)
                a = state['commit_spectrum']
                tail = running is not None and running.get('end_beat') is not None \
                    and access <= running['end_beat'] + INGRESS_TAIL
                if tail and access >= running['end_beat']:
                    raise Unsure('ARM in cycle %d: the last spectrum of the run has ended and '
                                 'INGRESS_RUNNING is still 1 (cycles %d to %d), where the '
                                 'specification does not give ingress_ctrl_spectrum'
                                 % (access, running['end_beat'], running['end_beat']
                                    + INGRESS_TAIL))
                if tail and a < running['spectra'] \
                        and a >= -(-(access - running['start']) // frame):
                    raise ValueError('ARM in cycle %d for spectrum %d meets the decision of the '
                                     'last spectrum of a stopped run' % (access, a))
                if tail and a < running['spectra']:
                    # after a STOP the ingress runs to the end of its spectrum, and the
                    # spectra after the last one decided stay open
                    result.late_arms.append(access)
                    late_changes.append((access + 1, True))
                    result.events.append(('arm', access, a, 'late after a stop'))
                    continue
                if running is None or running.get('end_beat') is not None:
                    commit = Commit(access, a, cfg)
                    state['commit'] = commit
                    result.commits.append(commit)
                    late_changes.append((access + 1, False))
                    result.events.append(('arm', access, a, 'while stopped'))
                    continue
                first_open = max(0, -(-(access - running['start']) // frame))
                if a >= first_open:
                    commit = Commit(access, a, cfg)
                    state['commit'] = commit
                    result.commits.append(commit)
                    state['config_count'] = (state['config_count'] + 1) & 0xFFFF
                    running['configs'].append((a, state['config_count'], cfg))
                    commit.run = running
                    commit.take = running['start'] + 1 + a * frame
                    commit.count = state['config_count']
                    late_changes.append((access + 1, False))
                    result.events.append(('arm', access, a, 'taken'))
                else:
                    result.late_arms.append(access)
                    late_changes.append((access + 1, True))
                    result.events.append(('arm', access, a, 'late'))
    waiting = state['waiting']
    if waiting is not None:
        begin_run(waiting['access'], waiting['beat'])
    running = state['running']
    if running is not None and running.get('end_beat') is None:
        last = (cycles - running['start']) // frame - 1
        close(running, max(last, 0))

    result.pps = pins
    result.timeline = timeline
    result.access = [access for access, _ in scheduled]
    if len(result.access) != len(timeline):
        raise ValueError('timeline and schedule differ in length')
    result.cycles = cycles
    result.time_base = checker
    result.expected_stats = _stats
    return result


def _coefficients(table, sizes):
    values = np.zeros(2 * sizes.points, dtype=np.int64)
    for index, word in table.items():
        if word is None:
            raise ValueError('coefficient %d was written from a staging slot left undefined '
                             'by reset' % index)
        if index < 2 * sizes.points:
            value = word & 0x3FFFF
            values[index] = value - (1 << 18) if value >> 17 else value
    return values


def _stats(result, stats, records, errors):
    """Expected statistics counters at the end of the case: a value, or (low, high)
    where the fate of some records depends on bus timing."""
    checker = result.time_base
    after = -1
    if result.resets:
        cycle, length = result.resets[-1]
        after = cycle + length + pps.RESET_RELEASE
    # STATS_CLEAR keeps the events of its own cycle
    after = max([after] + [access - 1 for access in result.stats_clears if access > after])
    # the counters are read from the last cycle of the case on
    window = (result.cycles - 4, result.cycles + 64)
    for event in checker.missing + checker.doubled:
        if window[0] <= event <= window[1]:
            raise ValueError('PPS decision in cycle %d meets the counter reads' % event)
    out = {'STAT_SPECTRA': stats['spectra'],
           'STAT_ZERO_FILLED': stats['zero_filled_beats'],
           'STAT_OVERRANGE': stats['overrange_samples'],
           'STAT_SATURATION': stats['saturation_spectra'],
           'STAT_FLAGGED': stats['flagged_channels'],
           'STAT_FFT_OVERFLOW': stats['overflow_spectra'],
           'STAT_PATTERN_ERRORS': stats['pattern_errors'],
           'STAT_PPS_MISSING': checker.count_events(checker.missing, after, result.cycles),
           'STAT_PPS_DOUBLED': checker.count_events(checker.doubled, after, result.cycles),
           'STAT_AXI_ERRORS': errors}
    if stats.get('candidates_dropped') is not None:
        out['STAT_CANDIDATES_DROPPED'] = stats['candidates_dropped']
    for ring in (0, 1):
        # the counters restart at the last reset, so records listed from before it are left out
        counted = [r for r in records[ring] if not r.get('before_reset')]
        certain = sum(1 for r in counted if r['flag'] == 'must')
        uncertain = len(counted) - certain
        dropped = stats['dropped'][ring]
        if uncertain:
            out['STAT_PUBLISHED%d' % ring] = (certain, certain + uncertain)
            out['STAT_DROPPED%d' % ring] = (dropped, dropped + uncertain)
        else:
            out['STAT_PUBLISHED%d' % ring] = certain
            out['STAT_DROPPED%d' % ring] = dropped
    return out


def expected_irq(result, sizes, search_registers=None):
    """Lines of expected_irq.txt: every take with its completion window, every late
    ARM access, and from the search registers every accepted candidate push and the
    window of every refusal verdict."""
    lines = []
    for commit in result.commits:
        if commit.take is None or commit.take >= result.cycles:
            continue
        if commit.cancel is not None or (commit.reset is not None and commit.reset <= commit.take):
            continue
        if commit.reset is not None:
            lines.append('commit %d reset' % commit.take)
            continue
        low, high = commit.done_window(sizes)
        lines.append('commit %d %d %d' % (commit.take, low, high))
    lines += ['late_arm %d' % access for access in result.late_arms]
    if search_registers is not None:
        lines += search_irq(result, search_registers)
    return lines


def search_irq(result, registers):
    """SEARCH_REFUSED and CANDIDATE events. A push is exact, and only an accepted one
    sets CANDIDATE. A verdict is known to a window, and a window that a reset or a
    run end may cut short is listed as refused_maybe. The lists end at the last
    cycle of the case, and the testbench does not judge the events after it."""
    lines = ['search_until %d' % result.cycles]
    registers.queue.advance(result.cycles)
    lines += ['candidate %d' % cycle for cycle in registers.queue.accepted
              if cycle < result.cycles]
    resets = [cycle for cycle, _ in result.resets]
    for low, high, certain in registers.refused_events():
        if low >= result.cycles:
            continue
        cut = [cycle for cycle in resets if low <= cycle <= high]
        if cut:
            high = min(cut)
            certain = False
        lines.append('%s %d %d' % ('refused' if certain else 'refused_maybe', low, high))
    return lines
