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
    drops = 0
    unknown = False
    used = 0
    out = []
    for item in stream:
        if reset_at is not None and item['start_cycle'] < reset_at + 1000:
            continue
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
