from . import records

BURST_WORDS = 16
PAGE_WORDS = 256


def record_words(item):
    return -(-(records.HEADER_BYTES + len(item['payload'])) // 16)


def burst_times(item):
    """Estimated AW times of the payload and header bursts of one record."""
    words = record_words(item) - 8
    count = max(1, -(-words // BURST_WORDS))
    span = max(1, item['end_cycle'] - item['start_cycle'])
    times = [item['start_cycle'] + span * (i + 1) // count for i in range(count)]
    return times + [item['end_cycle'] + 4]


def fifo_words(ring, points):
    return max(5 * points // 128, 64) if ring == 0 else max(points // 128, 128)


def stall_held(item, ring, words, begin, earlier, points):
    """Whether a stall from cycle begin certainly leaves the record whole. A record
    that has ended before the stall has its header slot, and so has the first one to
    end after it, because at most the record before it still waits for the bus there.
    Both need a FIFO that holds two payloads. earlier gives the end cycles of the two
    records before it on its ring, and every end cycle is a bound from above."""
    if 2 * (words - 8) > fifo_words(ring, points):
        return False
    previous, before = earlier
    if item['end_cycle'] <= begin:
        return True
    return previous is not None and previous <= begin \
        and (before is None or before <= begin - HEADER_WAIT)


def stall_fate(item, ring, words, stalls, publish, earlier=(None, None), points=None):
    """'abort' when an AXI stall certainly overflows the record's FIFO, 'unsure' when
    it comes between the record's first beat and its publication and may cut the
    record, 'held' when it only delays the publication, None otherwise."""
    fate = None
    for begin, length in stalls:
        end = begin + length
        span = max(1, item['end_cycle'] - item['start_cycle'])
        inside = item['start_cycle'] + 600 <= begin and end <= item['end_cycle'] - 600
        # ring 0 payloads arrive as 16 evenly spread dumps, so words scale with time
        if ring == 0 and inside:
            points = len(item['payload']) // 9
            if (words - 8) * length // span >= 2 * fifo_words(ring, points):
                return 'abort'
        if item['start_cycle'] - 600 <= end and begin <= publish + 600:
            if points is not None and stall_held(item, ring, words, begin, earlier, points):
                fate = fate or 'held'
            else:
                fate = 'unsure'
    return fate


def ring_stretches(changes, ring):
    """Stretches of a ring from its enable writes and stops: [enable, stop or None, size].
    The ring start itself waits for the records of the stretch before, see assign."""
    out = []
    for access, which, geometry in changes:
        if which != ring:
            continue
        if geometry is not None:
            out.append([access, None, geometry[1]])
        elif out and out[-1][1] is None:
            out[-1][1] = access
    return out


def ring_state(stretches, cycle):
    """The stretch active in a cycle (None when the ring is inactive) and whether a
    ring start or stop lies near it."""
    active = None
    near = False
    for stretch in stretches:
        start, stop, _ = stretch
        if start <= cycle and (stop is None or cycle < stop):
            active = stretch
        near = near or abs(cycle - start) < RING_CHANGE_MARGIN \
            or (stop is not None and abs(cycle - stop) < RING_CHANGE_MARGIN)
    return active, near


# margin of the estimated first and last beat of a record at the DMA input
EDGE_MARGIN = 600
# longest wait of a fault for the W data of the accepted bursts before their responses
FAULT_DRAIN = 300
# seeded wait between the last response and the fault's own sequence
FAULT_GAP = 48
# longest the burst that a fault answers takes from its AW to its response
FAULT_BURST = 400
# longest a completed header waits for the bus outside a stall
HEADER_WAIT = 128
# a record that begins this close to a ring start or stop may fall on either side
RING_CHANGE_MARGIN = 200


def fault_latest(request, latency):
    """Last cycle in which the testbench slave gives a fault asked for in cycle request:
    every accepted burst answered, the seeded gap, then one more burst and its response."""
    return request + 2 * latency + FAULT_DRAIN + FAULT_GAP + FAULT_BURST


def halt_fate(item, halt, publish):
    """'drop' when the fault that halts the DMA certainly finds the record unpublished,
    'unsure' when it may, None when the record is certainly published before it.

    AWREADY is low from the fault's request cycle until every burst is answered, so
    a record is published only if its header burst was accepted before the
    request. With an SLVERR before the fault, the first response after the
    request is that SLVERR instead. A record that ends after the request has its
    header burst offered after it."""
    if halt is None or publish < halt['request'] - 500:
        return None
    if item['end_cycle'] - EDGE_MARGIN >= halt['request']:
        return 'drop'
    return 'unsure'


def error_time(streams, burst_index):
    if burst_index is None or burst_index < 0:
        return None
    times = sorted(t for stream in streams for item in stream if item['kind'] == 'record'
                   for t in burst_times(item))
    if burst_index >= len(times):
        return None
    return times[burst_index]


def assign(stream, ring, host, cycles, latency, error_at, reset_at=None, dropped=None):
    """Turns one ring's record stream into expected records with must/may flags."""
    if not host.get('rings_enabled', True):
        # an inactive ring drops every record that begins
        begun = [item for item in stream if item['start_cycle'] < cycles
                 and (reset_at is None or item['start_cycle'] >= reset_at + 1000)]
        if dropped is not None:
            dropped[ring] += len(begun)
        return []
    size_words = host['ring%d_size' % ring] // 16
    policy = host['tail_policy']
    hold = None
    if policy.startswith('hold_until_cycle'):
        hold = int(policy.split()[1])
    margin = 2 * latency + 3000
    stalls = host.get('axi_stall', [])
    drops = 0
    unknown = False
    used = 0
    out = []
    before_reset = True
    # without ring writes in the plan the ring runs from the setup with the host's size
    stretches = ring_stretches(host.get('ring_changes', [(-1, ring, (0, size_words * 16))]),
                               ring)
    current = None
    held_until = None
    last_publish = None
    ends = [item['end_cycle'] for item in stream if item['kind'] == 'record']
    earlier = {}
    for index, item in enumerate(item for item in stream if item['kind'] == 'record'):
        earlier[id(item)] = (ends[index - 1] if index >= 1 else None,
                             ends[index - 2] if index >= 2 else None)
    for item in stream:
        if reset_at is not None and item['start_cycle'] < reset_at + 1000:
            if not host.get('list_before_reset') or item['kind'] == 'abort' \
                    or item['start_cycle'] >= reset_at:
                continue
            # published or abandoned depending on the bus, and the reset clears the drop counter
            header = dict(item['header'])
            header['drop_count'] = 0
            out.append({'first_spectrum': item['first_spectrum'], 'flag': 'may',
                        'data': records.make_record(ring, header, item['payload']),
                        'run': item.get('run', 0), 'before_reset': True})
            continue
        if reset_at is not None and before_reset:
            before_reset = False
            drops = 0
            unknown = False
            used = 0
        if item['kind'] == 'abort':
            drops += 1
            if dropped is not None:
                dropped[ring] += 1
            continue
        words = record_words(item)
        publish = item['end_cycle'] + words + latency + 500
        if item['start_cycle'] > cycles or publish > cycles + margin:
            continue
        stretch, near = ring_state(stretches, item['start_cycle'])
        if stretch is None and not near:
            # an inactive ring drops every record that begins
            drops += 1
            if dropped is not None:
                dropped[ring] += 1
            continue
        if stretch is not None and stretch is not current:
            # a ring start waits for the records of the stretch before it to go
            if current is not None:
                held_until = last_publish
            current = stretch
            used = 0
        if stretch is not None:
            size_words = stretch[2] // 16
        certain = publish < cycles - 500 and not near
        if held_until is not None and item['start_cycle'] < held_until + RING_CHANGE_MARGIN:
            certain = False
        admitted = words <= size_words - 1
        if 2 * words > size_words - 1 and hold is None and admitted:
            # the host may not have freed the previous record in time
            certain = False
        if hold is not None:
            if item['start_cycle'] < hold - margin:
                admitted = used + words <= size_words - 1
                if admitted:
                    used += words
            elif item['start_cycle'] <= hold + margin:
                certain = False
        if error_at is not None and item['start_cycle'] <= error_at + margin \
                and publish >= error_at - margin:
            certain = False
        halt = halt_fate(item, host.get('halt'), publish)
        if halt == 'drop':
            drops += 1
            if dropped is not None:
                dropped[ring] += 1
            continue
        if halt == 'unsure':
            certain = False
        fate = stall_fate(item, ring, words, stalls, publish, earlier[id(item)],
                          host.get('points'))
        if fate in ('held', 'unsure'):
            # a stall delays the publication, and a ring start that waits for the record
            publish = max([publish] + [begin + length + words + latency + 500
                                       for begin, length in stalls if begin <= publish])
        if fate == 'held':
            certain = certain and publish < cycles - 500
        if fate == 'abort' and admitted:
            drops += 1
            if dropped is not None:
                dropped[ring] += 1
            continue
        if fate == 'unsure':
            certain = False
        if certain and not admitted:
            drops += 1
            if dropped is not None:
                dropped[ring] += 1
            continue
        flag = 'must' if certain and not unknown else 'may'
        header = dict(item['header'])
        header['drop_count'] = drops
        data = records.make_record(ring, header, item['payload'])
        out.append({'first_spectrum': item['first_spectrum'], 'data': data, 'flag': flag,
                    'run': item.get('run', 0)})
        last_publish = publish if last_publish is None else max(last_publish, publish)
        if certain:
            unknown = False
            drops = 0
        else:
            unknown = True
    return out
