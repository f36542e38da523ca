import bisect

# the internal reset is released two edges after rst_n rises
RESET_RELEASE = 2


class PpsChecker:
    """PPS checker and time base of the control unit over a whole case.

    pins: cycles in which the PPS pin rises. settings: (access cycle, 'period' or
    'tolerance', value) for every write of PPS_PERIOD and PPS_TOLERANCE. resets:
    (cycle, length) of every scenario reset. Decisions are made up to cycle end."""

    def __init__(self, pins, settings, resets, end):
        self.accepted = []      # (edge cycle, new count)
        self.missing = []       # decision cycles
        self.doubled = []       # edge cycles
        self.points = [(0, 0, None)]   # (first cycle, count, offset origin or None)
        self.lock_changes = [(0, False)]   # (cycle from which STATUS.PPS_LOCKED reads it, value)
        self.period_at = [(0, 0)]
        self.resets = [(cycle, cycle + length + RESET_RELEASE) for cycle, length in resets]

        # the access cycle of a period write decides nothing, and an edge there is ignored
        self._period_accesses = {access for access, kind, _ in settings if kind == 'period'}
        events = [(pin + 1, 2, 'edge', None) for pin in pins
                  if pin + 1 not in self._period_accesses]
        # a period write acts from the cycle after its access, a tolerance write
        # from the cycle after that
        events += [(access + (2 if kind == 'tolerance' else 1), 1, kind, value)
                   for access, kind, value in settings]
        events += [(cycle, 0, 'reset', length) for cycle, length in resets]
        events.sort(key=lambda e: (e[0], e[1]))

        self._period = 0
        self._tolerance = 0
        self._locked = False
        self._reference = None
        self._good = 0
        self._count = 0
        self._examined = 0   # first cycle whose window end is not yet decided
        blocked_until = 0
        for cycle, _, kind, value in events:
            self._flywheel(cycle)
            if kind == 'reset':
                self._period = self._tolerance = 0
                self._unlock(cycle)
                self._count = 0
                self.points.append((cycle, 0, None))
                self.period_at.append((cycle, 0))
                blocked_until = cycle + value + RESET_RELEASE
            elif kind == 'period':
                self._period = value
                self.period_at.append((cycle, value))
                self._unlock(cycle)
            elif kind == 'tolerance':
                self._tolerance = value
            elif cycle > blocked_until:
                self._edge(cycle)
        self._flywheel(end)

    # CHECKER
    def _unlock(self, cycle):
        if self._locked:
            self.lock_changes.append((cycle, False))
        self._locked = False
        self._reference = None
        self._good = 0

    def _accept(self, cycle):
        self._reference = cycle
        self._count += 1
        self.accepted.append((cycle, self._count))
        self.points.append((cycle, self._count, cycle))

    def _flywheel(self, cycle):
        """Window ends in cycles before cycle: missing decisions of a locked checker,
        and the end of an unlocked checker's reference."""
        period, tolerance = self._period, self._tolerance
        while period and self._reference is not None:
            # A window ends in the first cycle at or past reference + P + T with the
            # tolerance in force, so a lowered tolerance that puts that point in the
            # past ends it in the first cycle the new value acts.
            decision = max(self._reference + period + tolerance, self._examined)
            if decision >= cycle or decision in self._period_accesses:
                break
            if not self._locked:
                self._reference = None
                break
            self._miss(decision)
        self._examined = max(self._examined, cycle)

    def _miss(self, decision):
        self.missing.append(decision)
        self._reference += self._period
        self._count += 1
        # the new second began at the expected edge, whatever the tolerance
        self.points.append((decision + 1, self._count, self._reference))

    def _edge(self, cycle):
        period, tolerance = self._period, self._tolerance
        if not period:
            return
        if self._locked:
            # Past the window only in the cycle a lowered tolerance acts. The missing
            # decision comes first, and the edge meets the moved reference.
            if cycle - self._reference > period + tolerance:
                self._miss(cycle)
            if cycle - self._reference >= period - tolerance:
                self._accept(cycle)
            else:
                self.doubled.append(cycle)
            return
        if self._reference is not None and cycle - self._reference > period + tolerance:
            self._reference = None
        if self._reference is None:
            self._reference = cycle
            self._good = 0
        elif period - tolerance <= cycle - self._reference <= period + tolerance:
            self._good += 1
            self._reference = cycle
            # The second consecutive good edge is the first accepted one, and
            # STATUS shows the lock from the next cycle.
            if self._good >= 2:
                self._locked = True
                self.lock_changes.append((cycle + 1, True))
                self._accept(cycle)
        else:
            self._reference = cycle
            self._good = 0

    # QUERIES
    @staticmethod
    def _last(items, cycle):
        keys = [item[0] for item in items]
        index = bisect.bisect_right(keys, cycle) - 1
        return items[index]

    def __call__(self, beat):
        """PPS count and sample offset of pin beat beat."""
        _, count, origin = self._last(self.points, beat)
        if origin is None:
            raise ValueError('spectrum before the first accepted PPS edge at pin beat %d' % beat)
        return count, (8 * (beat - origin)) & 0xFFFFFFFF

    def count_at(self, cycle):
        return self._last(self.points, cycle)[1]

    def locked_at(self, cycle):
        return self._last(self.lock_changes, cycle)[1]

    def period_in(self, cycle):
        return self._last(self.period_at, cycle)[1]

    def last_accepted(self, before):
        """Last accepted edge in a cycle before the given one, or None."""
        found = None
        for edge, count in self.accepted:
            if edge < before:
                found = (edge, count)
        return found

    def first_accepted(self, earliest):
        for edge, count in self.accepted:
            if edge >= earliest:
                return edge
        return None

    def count_events(self, events, after, before):
        return sum(1 for c in events if after < c < before)
