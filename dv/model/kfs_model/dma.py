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


def stall_fate(item, ring, words, stalls, publish):
    """'abort' when an AXI stall certainly overflows the record's FIFO, 'unsure' when
    it comes between the record's first beat and its publication, None otherwise."""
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
            fate = 'unsure'
    return fate


# margin of the estimated first and last beat of a record at the DMA input
EDGE_MARGIN = 600
# longest wait of a fault for the W data of the accepted bursts before their responses
FAULT_DRAIN = 300
# seeded wait between the last response and the fault's own sequence
FAULT_GAP = 48
# longest the burst that a fault answers takes from its AW to its response
FAULT_BURST = 400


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
        certain = publish < cycles - 500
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
        fate = stall_fate(item, ring, words, stalls, publish)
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
        if certain:
            unknown = False
            drops = 0
        else:
            unknown = True
    return out
