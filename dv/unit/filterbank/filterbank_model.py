#!/usr/bin/env python3
"""Vector generator and checker for the filterbank unit testbench."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "separate"))
from separate_model import STATUS_FIELDS, TAG_FIELDS, pack_frame  # noqa: E402

I_MAX = 2 * 65535
TABLE_FB_GAIN = 1
TABLE_PFB_COEF = 0
POWER_W = 4 + 4 * 17
FRAME_W = 151
OP_W = 1 + 1 + 2 + 20 + 32
CFG_W = 1 + 3 + 9 + 2 + 5
ABORT_LATENCY = 25  # cycles from the first cycle without valid to abort
BREAK_GAP = ABORT_LATENCY  # earliest frame start after a broken frame, in the same count
CLOSE_TO_END = 12  # record_end beat of the search tap after the close mark
SEARCH_C_MIN = 4  # log2 C from which the accumulator overlay is open

HEADER_FIELDS = [("block_word", 512), ("reserved_15", 32), ("reserved_14", 32),
                 ("masked_channels", 32), ("spectra", 32), ("blanked_blocks", 32),
                 ("flagged_blocks", 32), ("saturation_count", 32), ("overflow_spectra", 32),
                 ("drop_count", 32), ("format", 16), ("config_count", 16),
                 ("sample_offset", 32), ("pps_count", 32), ("flags", 16),
                 ("first_spectrum_hi", 16), ("first_spectrum_lo", 32), ("length", 32),
                 ("magic", 16), ("version", 8), ("record_type", 8)]


def pack_header(values):
    word = 0
    for name, width in HEADER_FIELDS:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


# MODEL
def effective(cfg):
    c = min(cfg["channel_log2"], 6)
    s = 1 if cfg["time_sum"] == 0 else min(cfg["time_sum"], 256)
    code = 2 if cfg["bits"] == 3 else cfg["bits"]
    return c, s, code, [8, 4, 2][code], cfg["shift"]


def channel_sums(values, masks, c):
    data = np.where(masks, 0, values).astype(np.int64)
    total = data.reshape(-1, 1 << c).sum(axis=1)
    if c == 0:
        return total
    return (total + (1 << (c - 1))) >> c


def requantize(acc, table, shift, bits):
    out = []
    for o, a in enumerate(acc):
        gain, offset = table[o]
        p = int(a) * gain
        q = p if shift == 0 else (p + (1 << (shift - 1))) >> shift
        out.append(min(max(q + offset, 0), (1 << bits) - 1))
    return out


def tap_groups(values):
    """Search tap beats of one record: four values per group, channel order."""
    return [tuple(values[i:i + 4]) for i in range(0, len(values), 4)]


def expected_marks(meta):
    """Restart, run_end and loaded-setting changes, as the Filterbank note defines them.

    A mark reports an event at the input one cycle late, and a reset clears the
    loaded settings from the cycle after its first reset line.
    """
    zeros = (0, 0, 0, 0)
    valid_prev = False
    loaded = False
    loaded_count = 0
    loaded_cfg = zeros
    restarts, run_ends, changes = [], [], []
    for cycle, m in enumerate(meta):
        if m["reset"]:
            if loaded_cfg != zeros:
                changes.append((cycle + 1, zeros))
            valid_prev, loaded, loaded_count, loaded_cfg = False, False, 0, zeros
            continue
        start = m["valid"] and m["start"]
        restart = start and (not loaded or not valid_prev or m["count"] != loaded_count)
        if valid_prev and (not m["valid"] or restart):
            run_ends.append(cycle + 1)
        if restart:
            restarts.append(cycle + 1)
            loaded, loaded_count = True, m["count"]
            if m["cfg"] != loaded_cfg:
                changes.append((cycle + 1, m["cfg"]))
                loaded_cfg = m["cfg"]
        valid_prev = m["valid"]
    return restarts, run_ends, changes


def pack_payload(values, bits):
    per_beat = 128 // bits
    beats = []
    for start in range(0, len(values), per_beat):
        word = 0
        for i, v in enumerate(values[start:start + per_beat]):
            word |= v << (i * bits)
        beats.append(word)
    return beats


class Scenario:
    def __init__(self, log2_points, rng):
        self.n = 1 << log2_points
        self.cycles = self.n // 8
        self.channels = self.n // 2
        self.rng = rng
        self.lines = []
        self.meta = []  # input events per line, for the search tap marks
        self.records = []
        self.ops = []  # expected responses
        self.table = {o: (0, 0) for o in range(self.channels)}
        self.table_known = set()
        self.cfg = {"enable": 0, "channel_log2": 0, "time_sum": 1, "bits": 0, "shift": 0}
        self.loaded_enable = 0
        self.counts = []
        self.pending_ops = []
        self.spectrum = int(rng.integers(0, 1 << 47))

    # vector lines
    def line(self, frame=0, power=0, cfg=None, op=None, reset=0, meta=None):
        meta = meta or {"valid": 0, "start": 0, "end": 0, "count": 0, "cfg": None, "narrow": 0}
        meta["reset"] = reset
        self.meta.append(meta)
        cfg = cfg or self.cfg
        word = (meta["narrow"] << 2) | (reset << 1) | cfg["enable"]
        word = (word << 3) | cfg["channel_log2"]
        word = (word << 9) | cfg["time_sum"]
        word = (word << 2) | cfg["bits"]
        word = (word << 5) | cfg["shift"]
        op_word = 0
        if op is not None:
            op_word = (1 << 55) | (op["write"] << 54) | (op["table_id"] << 52) | \
                (op["index"] << 32) | op["wdata"]
        word = (word << OP_W) | op_word
        word = (word << FRAME_W) | frame
        word = (word << POWER_W) | power
        self.lines.append(word)

    def junk_cfg(self):
        return {"enable": int(self.rng.integers(0, 2)), "channel_log2": int(self.rng.integers(0, 8)),
                "time_sum": int(self.rng.integers(0, 512)), "bits": int(self.rng.integers(0, 4)),
                "shift": int(self.rng.integers(0, 32))}

    def idle(self, cycles, ops=(), first_op=64, placed=None):
        """Valid low for a number of cycles, with table operations spaced out or placed by cycle."""
        ops = list(ops)
        placed = dict(placed or {})
        for c in range(cycles):
            op = None
            # the unit counts as running until its pipeline has drained
            if ops and c >= first_op and (c - first_op) % 8 == 0:
                op = ops.pop(0)
                self.expect_op(op, running=False)
            elif c in placed:
                op = placed.pop(c)
                self.expect_op(op, running=False)
            self.line(op=op)
        assert not ops and not placed, "idle period too short for its table operations"

    def expect_op(self, op, running):
        if op["table_id"] != TABLE_FB_GAIN:
            self.ops.append(("none", 0))
            return
        if op["index"] >= self.channels:
            self.ops.append((1, None))
            return
        if op["write"]:
            if self.loaded_enable and running:
                self.ops.append((1, None))
                return
            gain = op["wdata"] & 0x7FFF
            offset = (op["wdata"] >> 16) & 0xFF
            offset = offset - 256 if offset & 0x80 else offset
            self.table[op["index"]] = (gain, offset)
            self.table_known.add(op["index"])
            self.ops.append((0, None))
        else:
            gain, offset = self.table[op["index"]]
            self.ops.append((0, ((offset & 0xFF) << 16) | gain if op["index"] in self.table_known else None))

    @staticmethod
    def write_op(index, gain, offset, table_id=TABLE_FB_GAIN):
        junk = 0x8000 | (0xA5 << 24)
        return {"write": 1, "table_id": table_id, "index": index,
                "wdata": (gain & 0x7FFF) | ((offset & 0xFF) << 16) | junk}

    @staticmethod
    def read_op(index, table_id=TABLE_FB_GAIN):
        return {"write": 0, "table_id": table_id, "index": index, "wdata": 0}

    # frames
    def reset(self, cycles):
        for _ in range(cycles):
            self.line(reset=1)
        self.loaded_enable = 0
        if self.counts and self.counts[-1] != 0:
            self.counts.append(0)

    def run(self, segments, break_at=None, reset_at=None, placed=None):
        """segments: list of (count, cfg, frames, ops) where frames is a list of (values, masks).

        placed maps (segment, frame, cycle) to a table operation started on that beat.
        """
        placed = dict(placed or {})
        for seg_index, (count, cfg, frames, ops) in enumerate(segments):
            # which enable a request sees on the restart beat itself is not specified
            assert (seg_index, 0, 0) not in placed or self.loaded_enable == cfg["enable"]
            self.loaded_enable = cfg["enable"]
            self.counts.append(count)
            c, s, code, bits, shift = effective(cfg)
            loaded = (cfg["enable"], c, s - 1, code)
            narrow = int(cfg["enable"] and c < SEARCH_C_MIN)
            group = []
            made = 0
            for f_index, (values, masks) in enumerate(frames):
                tag = {"spectrum": self.spectrum, "pps_count": int(self.rng.integers(0, 1 << 32)),
                       "sample_offset": int(self.rng.integers(0, 1 << 32)),
                       "config_count": count, "diode_on": int(self.rng.integers(0, 2))}
                self.spectrum += 1
                status = {"zero_filled": int(self.rng.random() < 0.1),
                          "diode_transition": int(self.rng.random() < 0.1),
                          "fft_overflow": int(self.rng.random() < 0.2),
                          "saturation_count": int(self.rng.choice([0, 0, 1, 65535,
                                                                   int(self.rng.integers(0, 1 << 16))]))}
                cut = break_at if break_at is not None else reset_at
                broken = cut is not None and seg_index == len(segments) - 1 \
                    and f_index == len(frames) - 1
                frame_ops = list(ops) if f_index == 1 else []
                cycles = cut if broken else self.cycles
                for t in range(cycles):
                    # committed cfg holds the new values from the restart on, junk elsewhere
                    shown = cfg if (f_index == 0 or self.rng.random() < 0.5) else self.junk_cfg()
                    op = None
                    if frame_ops and t >= 10 and t % 10 == 0:
                        op = frame_ops.pop(0)
                        self.expect_op(op, running=True)
                    elif (seg_index, f_index, t) in placed:
                        op = placed.pop((seg_index, f_index, t))
                        self.expect_op(op, running=True)
                    power = 0
                    for i in reversed(range(4)):
                        power = (power << 17) | int(values[4 * t + i])
                    mask_bits = 0
                    for i in reversed(range(4)):
                        mask_bits = (mask_bits << 1) | int(masks[4 * t + i])
                    power |= mask_bits << 68
                    junk_tag = {k: int(self.rng.integers(0, 1 << 16)) for k, _ in TAG_FIELDS}
                    junk_status = {k: int(self.rng.integers(0, 1 << 16)) for k, _ in STATUS_FIELDS}
                    frame = pack_frame(1, int(t == 0), int(t == self.cycles - 1),
                                       tag if t == 0 else junk_tag,
                                       status if t == self.cycles - 1 else junk_status)
                    meta = {"valid": 1, "start": int(t == 0), "end": int(t == self.cycles - 1),
                            "count": count, "cfg": loaded, "narrow": narrow}
                    self.line(frame=frame, power=power, cfg=shown, op=op, meta=meta)
                assert not frame_ops
                if broken:
                    assert not placed
                    if reset_at is not None:
                        assert len(group) != s - 1, "reset only outside a record's last spectrum"
                        self.reset(3)
                    elif cfg["enable"] and len(group) == s - 1:
                        # every word whose channels all arrived still reaches the tap
                        words = (4 * cut >> c) // 8
                        partial = self.make_record(group + [(tag, status, values, masks)], cfg, 0)
                        self.records.append({"aborted": True,
                                             "abort_cycle": len(self.lines) + ABORT_LATENCY,
                                             "tap": tap_groups(partial["values"][:8 * words])})
                    break
                group.append((tag, status, values, masks))
                if len(group) == s:
                    if cfg["enable"]:
                        record = self.make_record(group, cfg, int(made == 0))
                        record["close"] = len(self.lines)
                        self.records.append(record)
                    made += 1
                    group = []
        assert not placed, "table operations placed outside the run"

    def make_record(self, group, cfg, restart):
        c, s, code, bits, shift = effective(cfg)
        acc = None
        masked = 0
        flags = {"zero_filled": 0, "diode_transition": 0, "fft_overflow": 0, "saturation": 0}
        overflow = 0
        saturation = 0
        for tag, status, values, masks in group:
            u = channel_sums(values, masks, c)
            acc = u if acc is None else acc + u
            masked += int(np.sum(masks))
            flags["zero_filled"] |= status["zero_filled"]
            flags["diode_transition"] |= status["diode_transition"]
            flags["fft_overflow"] |= status["fft_overflow"]
            flags["saturation"] |= int(status["saturation_count"] != 0)
            overflow += status["fft_overflow"]
            saturation += status["saturation_count"]
        assert np.max(acc) < (1 << 25)
        table = [self.table[o] for o in range(len(acc))]
        values = requantize(acc, table, shift, bits)
        beats = pack_payload(values, bits)
        tag = group[0][0]
        flag_word = (restart << 5) | (flags["saturation"] << 4) | (flags["fft_overflow"] << 3) | \
            (flags["diode_transition"] << 2) | (flags["zero_filled"] << 1) | tag["diode_on"]
        header = pack_header({
            "masked_channels": masked, "spectra": s, "saturation_count": saturation,
            "overflow_spectra": overflow, "format": ((s - 1) << 8) | (c << 2) | code,
            "config_count": tag["config_count"], "sample_offset": tag["sample_offset"],
            "pps_count": tag["pps_count"], "flags": flag_word,
            "first_spectrum_hi": tag["spectrum"] >> 32,
            "first_spectrum_lo": tag["spectrum"] & 0xFFFFFFFF})
        return {"aborted": False, "beats": beats, "length": 128 + 16 * len(beats),
                "header": header, "first": tag["spectrum"], "cfg": (c, s, bits, shift),
                "values": values, "tap": tap_groups(values)}


def random_frames(scenario, count, kind, mask_rate, top=I_MAX):
    rng = scenario.rng
    frames = []
    for _ in range(count):
        if kind == "full":
            values = np.full(scenario.channels, I_MAX)
        elif kind == "small":
            values = rng.integers(0, top + 1, scenario.channels)
        else:
            values = rng.integers(0, I_MAX + 1, scenario.channels)
            values[rng.random(scenario.channels) < 0.05] = I_MAX
        masks = rng.random(scenario.channels) < mask_rate
        frames.append((values, masks))
    return frames


def table_race(sc, kind, write, count, lead, c=0, c_next=0, broken=1, gap=1):
    """One table request placed against the datapath's gain reads around a restart.

    "reset", "idle" and "commit" start the request lead cycles before an enabled
    spectrum, with enable 0 loaded by a reset, enable 1 loaded by the run before,
    or enable 0 loaded while running. "disable" and "break" follow an enabled
    spectrum with a disabled one and start the request lead cycles into it, while
    the record still reads its last gains. In "disable" the disabled spectrum is
    whole. In "break" it loses valid after `broken` beats, and an enabled run at
    C = 2^c_next starts `gap` cycles later, no earlier than the input rule
    allows. Returns the next free config count.
    """
    rng = sc.rng
    enabled = {"enable": 1, "channel_log2": c, "time_sum": 1, "bits": 0, "shift": 2}
    disabled = dict(enabled, enable=0)
    following = dict(enabled, channel_log2=c_next)

    # Entries whose word no record reads near the request, so each record sees
    # one value whatever the order of the write and the datapath read.
    entries = np.arange(sc.channels)
    outputs = sc.channels >> c
    if kind in ("disable", "break"):
        safe = (entries < outputs - 16) | (entries >= outputs)
        if kind == "break":
            outputs_next = sc.channels >> c_next
            safe &= (entries >= outputs_next) | ((entries >= outputs_next // 2) & (outputs_next >= 64))
    else:
        safe = (entries >= outputs) | ((entries >= outputs // 2) & (outputs >= 64))
    if write:
        index = int(rng.choice(entries[safe]))
        op = sc.write_op(index, int(rng.integers(0, 16)), int(rng.integers(-20, 21)))
    else:
        index = int(rng.integers(0, sc.channels))
        op = sc.read_op(index)

    def frames():
        return random_frames(sc, 1, "small", 0.1, 100)

    # a read at either parity while a spectrum streams
    running_read = {(0, 0, int(rng.integers(20, sc.cycles - 20))):
                    sc.read_op(int(rng.integers(0, sc.channels)))}

    if kind in ("disable", "break"):
        placed = dict(running_read)
        cut = broken if kind == "break" else None
        if cut is None or lead < cut:
            placed[(1, 0, lead)] = op
        sc.run([(count, enabled, frames(), []), (count + 1, disabled, frames(), [])],
               break_at=cut, placed=placed)
        count += 2
        if kind == "break":
            assert 0 < lead < broken + gap and gap >= BREAK_GAP
            sc.idle(gap, placed={lead - broken: op} if lead >= broken else None)
            sc.run([(count, following, frames(), [])])
            count += 1
    elif kind == "commit":
        sc.run([(count, disabled, frames(), []), (count + 1, enabled, frames(), [])],
               placed={(0, 0, sc.cycles - lead): op, (1, 0, 20): sc.read_op(index)})
        count += 2
    else:
        if kind == "reset":
            sc.reset(3)
            gap = lead + int(rng.integers(0, 4))
        else:
            gap = 64 + lead + int(rng.integers(0, 4))
        placed = dict(running_read)
        if lead == 0:
            # on the restart beat, refused under either enable
            assert kind == "idle"
            placed[(0, 0, 0)] = op
            sc.idle(gap)
        else:
            sc.idle(gap, placed={gap - lead: op})
        sc.run([(count, enabled, frames(), [])], placed=placed)
        count += 1

    sc.idle(80, placed={60: sc.read_op(index)})
    return count


def generate(args):
    rng = np.random.default_rng(args.seed)
    sc = Scenario(args.log2_points, rng)
    ch = sc.channels

    def cfg(enable, c, s, bits, shift):
        return {"enable": enable, "channel_log2": c, "time_sum": s, "bits": bits, "shift": shift}

    # table load while stopped, small gains on the first entries for the wide sums
    ops = []
    for o in range(ch):
        gain = int(rng.integers(1, 64)) if o < 16 else int(rng.integers(0, 1 << 15))
        ops.append(sc.write_op(o, gain, int(rng.integers(-128, 128))))
    ops += [sc.read_op(o) for o in (0, 5, ch - 1)]
    ops += [sc.read_op(ch), sc.write_op(ch + 3, 1, 1), sc.read_op(2, TABLE_PFB_COEF)]
    sc.idle(8 * len(ops) + 80, ops)

    # run 1: C=1 S=1 8 bits, C=64 S=256 full scale, a restart discarding a record
    sc.run([
        (1, cfg(1, 0, 1, 0, 24), random_frames(sc, 3, "random", 0.1), []),
        (2, cfg(1, 6, 256, 0, 24), random_frames(sc, 256, "full", 0.02),
         [sc.write_op(1, 7, 7), sc.read_op(1), sc.read_op(ch)]),
        (3, cfg(1, 2, 3, 1, 26), random_frames(sc, 7, "random", 0.3), []),
        (4, cfg(1, 1, 2, 2, 27), random_frames(sc, 4, "random", 0.0), []),
    ])
    sc.idle(400, [sc.write_op(o, int(rng.integers(0, 1 << 15)), int(rng.integers(-128, 128)))
                  for o in range(16)] + [sc.read_op(3)])

    # run 2: disabled, then C=8 S=5 2 bits, stopped with a record in progress
    sc.run([
        (5, cfg(0, 0, 1, 0, 24), random_frames(sc, 3, "random", 0.1),
         [sc.write_op(20, 100, -5), sc.read_op(20)]),
        (6, cfg(1, 3, 5, 2, 22), random_frames(sc, 11, "random", 0.1),
         [sc.write_op(21, 100, -5)]),
    ])
    sc.idle(200)

    # run 3: C=1 S=256, clamped settings, a frame broken in its last spectrum
    sc.run([
        (7, cfg(1, 0, 256, 0, 31), random_frames(sc, 257, "random", 0.05), []),
        (8, cfg(1, 7, 0, 3, 20), random_frames(sc, 2, "full", 0.5), []),
        (9, cfg(1, 0, 1, 0, 24), random_frames(sc, 2, "random", 0.1), []),
    ], break_at=60)
    sc.idle(100)

    # run 4: after the break
    sc.run([(10, cfg(1, 2, 1, 0, 24), random_frames(sc, 2, "random", 0.1), [])])

    # run 5: unit gains and small powers, so every rounding shows in the output
    sc.idle(8 * ch + 100, [sc.write_op(o, int(rng.integers(1, 4)), int(rng.integers(-20, 21)))
                           for o in range(ch)])
    sc.run([
        (11, cfg(1, 1, 1, 0, 0), random_frames(sc, 2, "small", 0.1, 150), []),
        (12, cfg(1, 4, 2, 0, 4), random_frames(sc, 2, "small", 0.1, 200), []),
        (13, cfg(1, 0, 4, 1, 7), random_frames(sc, 4, "small", 0.1, 100), []),
        (14, cfg(1, 5, 3, 2, 9), random_frames(sc, 3, "small", 0.0, 300), []),
    ])

    # run 6: reset in mid-spectrum, table access in the first cycle after it
    sc.run([(15, cfg(1, 0, 3, 0, 4), random_frames(sc, 4, "small", 0.1, 100), [])], reset_at=70)
    sc.idle(120, [sc.read_op(7), sc.write_op(7, 2, 3), sc.read_op(7)], first_op=0)
    sc.run([(16, cfg(1, 0, 1, 1, 4), random_frames(sc, 2, "small", 0.1, 100), [])])
    sc.idle(50)

    # run 7: table requests against the datapath's gain reads around a restart
    count = 17
    for kind in ("reset", "idle", "commit"):
        for lead in range(0 if kind == "idle" else 1, 7):
            count = table_race(sc, kind, True, count, lead)
    for c in (0, 1):
        for lead in range(1, 9):
            count = table_race(sc, "disable", True, count, lead, c)
        for broken in range(1, 4):
            for lead in sorted({1, broken, broken + 1, broken + BREAK_GAP - 1}):
                count = table_race(sc, "break", True, count, lead, c, 0, broken, BREAK_GAP)
    kinds = ("reset", "idle", "commit", "disable", "break", "break")
    for _ in range(40):
        kind = kinds[int(rng.integers(0, len(kinds)))]
        broken = int(rng.integers(1, 4))
        gap = BREAK_GAP + int(rng.integers(0, 3))
        lead = int(rng.integers(1, broken + gap)) if kind == "break" else int(rng.integers(1, 17))
        count = table_race(sc, kind, bool(rng.random() < 0.8), count, lead,
                           int(rng.choice([0, 0, 1, 1, 2, 3, 6])), int(rng.choice([0, 0, 0, 1, 2])),
                           broken, gap)
    sc.idle(50)

    # run 8: the search's channel counts, commits into and out of C below 16
    wide = ch >> SEARCH_C_MIN
    sc.idle(8 * wide + 100, [sc.write_op(o, int(rng.integers(1, 9)), int(rng.integers(-20, 21)))
                             for o in range(wide)])
    sc.run([
        (count, cfg(1, 4, 1, 0, 4), random_frames(sc, 3, "small", 0.1, 300), []),
        (count + 1, cfg(1, 5, 3, 1, 8), random_frames(sc, 6, "small", 0.1, 300), []),
        (count + 2, cfg(1, 6, 2, 2, 9), random_frames(sc, 4, "small", 0.1, 300), []),
        (count + 3, cfg(1, 0, 1, 0, 24), random_frames(sc, 2, "random", 0.1), []),
        (count + 4, cfg(1, 4, 2, 0, 5), random_frames(sc, 4, "small", 0.1, 300), []),
        (count + 5, cfg(1, 3, 2, 0, 5), random_frames(sc, 2, "small", 0.1, 300), []),
        (count + 6, cfg(1, 7, 1, 1, 6), random_frames(sc, 3, "small", 0.0, 300), []),
        (count + 7, cfg(0, 4, 1, 0, 4), random_frames(sc, 2, "small", 0.1, 300), []),
        (count + 8, cfg(1, 4, 4, 0, 3), random_frames(sc, 6, "small", 0.1, 300), []),
    ])
    count += 9
    sc.idle(60)

    # a C = 16 record cut in its last spectrum after two words, then a reset
    # inside a record and a stop and start
    sc.run([(count, cfg(1, 4, 2, 0, 4), random_frames(sc, 4, "small", 0.1, 300), [])], break_at=70)
    count += 1
    sc.idle(BREAK_GAP + 10)
    sc.run([(count, cfg(1, 4, 3, 0, 3), random_frames(sc, 2, "small", 0.1, 300), [])], reset_at=50)
    count += 1
    sc.idle(20)
    sc.run([(count, cfg(1, 5, 1, 0, 6), random_frames(sc, 3, "small", 0.1, 300), [])])
    count += 1
    sc.idle(40)
    sc.run([(count, cfg(1, 4, 1, 0, 4), random_frames(sc, 2, "small", 0.1, 300), [])])
    sc.idle(50)

    with open(args.vectors, "w") as handle:
        for line in sc.lines:
            handle.write(f"{line:x}\n")
    restarts, run_ends, loaded = expected_marks(sc.meta)
    np.save(args.expected, np.array({"records": sc.records, "ops": sc.ops, "counts": sc.counts,
                                     "restarts": restarts, "run_ends": run_ends, "loaded": loaded},
                                    dtype=object), allow_pickle=True)
    print(len(sc.lines))


# CHECK
def check(args):
    expected = np.load(args.expected, allow_pickle=True).item()
    errors = []
    records = []
    current = None
    responses = []
    counts = []
    end_state = None
    taps = []
    tap = None
    marks = {"close": [], "restart": [], "run_end": []}
    loaded = []
    with open(args.output) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "V":
                cycle, group, start, end, first = (int(v) for v in parts[1:6])
                values = tuple(int(v) for v in parts[6:10])
                if start:
                    if tap is not None:
                        errors.append(f"tap record_start inside a record at {cycle}")
                    tap = {"cycles": [], "groups": [], "values": [], "abort": None}
                if tap is None:
                    errors.append(f"tap beat outside a record at {cycle}")
                    continue
                tap["cycles"].append(cycle)
                tap["groups"].append(group)
                tap["values"].append(values)
                if end:
                    tap["end"], tap["first"] = cycle, first
                    taps.append(tap)
                    tap = None
                continue
            if parts[0] == "A":
                if tap is None:
                    errors.append(f"tap abort outside a record at {parts[1]}")
                else:
                    tap["abort"] = int(parts[1])
                    taps.append(tap)
                    tap = None
                continue
            if parts[0] == "K":
                for name, flag in zip(("close", "restart", "run_end"), parts[2:5]):
                    if int(flag):
                        marks[name].append(int(parts[1]))
                continue
            if parts[0] == "L":
                word = int(parts[2], 16)
                loaded.append((int(parts[1]), (word >> 13, (word >> 10) & 7, (word >> 2) & 0xFF,
                                               word & 3)))
                continue
            if parts[0] == "D":
                _, cycle, valid, start, end, abort, length, data = parts
                valid, start, end, abort = int(valid), int(start), int(end), int(abort)
                if abort:
                    if current is None:
                        errors.append(f"abort outside a record at {cycle}")
                    else:
                        current["aborted"] = True
                        current["abort_cycle"] = int(cycle)
                        records.append(current)
                        current = None
                    continue
                if start:
                    if current is not None:
                        errors.append(f"record_start inside a record at {cycle}")
                    current = {"beats": [], "length": int(length), "aborted": False, "cycle": int(cycle)}
                if current is None:
                    errors.append(f"beat outside a record at {cycle}")
                    continue
                current["beats"].append(int(data, 16))
                if end:
                    current["end"] = True
            elif parts[0] == "H":
                if current is None or not current.get("end"):
                    errors.append("header without record_end")
                    continue
                current["header"] = int(parts[1], 16)
                records.append(current)
                current = None
            elif parts[0] == "T":
                responses.append(parts[1:])
            elif parts[0] == "C":
                counts.append(int(parts[2]))
            elif parts[0] == "E":
                end_state = (int(parts[1]), int(parts[2]))

    want = expected["records"]
    if len(records) != len(want):
        errors.append(f"{len(records)} records, expected {len(want)}")
    for index, (got, exp) in enumerate(zip(records, want)):
        if got["aborted"] != exp["aborted"]:
            errors.append(f"record {index}: aborted {got['aborted']}, expected {exp['aborted']}")
            continue
        if exp["aborted"]:
            if got["abort_cycle"] != exp["abort_cycle"]:
                errors.append(f"record {index}: abort at {got['abort_cycle']}, expected {exp['abort_cycle']}")
            continue
        label = f"record {index} (C=2^{exp['cfg'][0]} S={exp['cfg'][1]} {exp['cfg'][2]} bits)"
        if got["length"] != exp["length"]:
            errors.append(f"{label}: length {got['length']}, expected {exp['length']}")
        if got["beats"] != exp["beats"]:
            bad = [i for i, (a, b) in enumerate(zip(got["beats"], exp["beats"])) if a != b]
            first = bad[0] if bad else None
            detail = f", first beat {first}: {got['beats'][first]:032x} vs {exp['beats'][first]:032x}" \
                if first is not None else ""
            errors.append(f"{label}: {len(got['beats'])} beats, expected {len(exp['beats'])}, "
                          f"{len(bad)} differ{detail}")
        if got["header"] != exp["header"]:
            diff = got["header"] ^ exp["header"]
            names = []
            shift = 1024
            for name, width in HEADER_FIELDS:
                shift -= width
                if (diff >> shift) & ((1 << width) - 1):
                    names.append(f"{name} {(got['header'] >> shift) & ((1 << width) - 1):#x} "
                                 f"vs {(exp['header'] >> shift) & ((1 << width) - 1):#x}")
            errors.append(f"{label}: header differs in {', '.join(names)}")

    # search tap, for every record made, complete or cut
    if tap is not None:
        errors.append("tap record left open at the end")
    if len(taps) != len(want):
        errors.append(f"{len(taps)} tap records, expected {len(want)}")
    for index, (got, exp) in enumerate(zip(taps, want)):
        label = f"tap record {index}"
        if got["values"] != exp["tap"]:
            bad = [i for i, (a, b) in enumerate(zip(got["values"], exp["tap"])) if a != b]
            errors.append(f"{label}: {len(got['values'])} groups, expected {len(exp['tap'])}, "
                          f"{len(bad)} differ")
        if got["groups"] != list(range(len(got["groups"]))):
            errors.append(f"{label}: groups out of order")
        cycles = got["cycles"]
        if any(cycles[i + 1] != cycles[i] + 1 for i in range(0, len(cycles) - 1, 2)):
            errors.append(f"{label}: the two beats of a word are not in consecutive cycles")
        if exp["aborted"]:
            if got["abort"] != exp["abort_cycle"] - 1:
                errors.append(f"{label}: abort at {got['abort']}, "
                              f"expected {exp['abort_cycle'] - 1}")
            continue
        if got["abort"] is not None:
            errors.append(f"{label}: aborted at {got['abort']}")
            continue
        if got["end"] != exp["close"] + CLOSE_TO_END:
            errors.append(f"{label}: record_end at {got['end']}, "
                          f"expected {exp['close'] + CLOSE_TO_END}")
        if got["first"] != exp["first"]:
            errors.append(f"{label}: first spectrum {got['first']:#x}, expected {exp['first']:#x}")
    closes = [r["close"] for r in want if not r["aborted"]]
    for name, exp in (("close", closes), ("restart", expected["restarts"]),
                      ("run_end", expected["run_ends"])):
        if marks[name] != exp:
            wrong = [(a, b) for a, b in zip(marks[name], exp) if a != b][:3]
            errors.append(f"{len(marks[name])} {name} marks, expected {len(exp)}, "
                          f"first differences {wrong}")
    if loaded[:1] != [(0, (0, 0, 0, 0))] or loaded[1:] != expected["loaded"]:
        wrong = [(a, b) for a, b in zip(loaded[1:], expected["loaded"]) if a != b][:3]
        errors.append(f"{len(loaded) - 1} loaded-setting changes, "
                      f"expected {len(expected['loaded'])}, first differences {wrong}")

    ops = expected["ops"]
    if len(responses) != len(ops):
        errors.append(f"{len(responses)} table responses, expected {len(ops)}")
    for index, (got, (error, rdata)) in enumerate(zip(responses, ops)):
        if error == "none":
            if got[1] != "none":
                errors.append(f"table op {index}: answered a foreign table")
            continue
        if got[1] != str(error):
            errors.append(f"table op {index}: error {got[1]}, expected {error}")
        elif rdata is not None and int(got[2], 16) != rdata:
            errors.append(f"table op {index}: read {got[2]}, expected {rdata:x}")

    if counts[1:] != expected["counts"]:
        errors.append(f"config counts {counts}, expected {expected['counts']}")
    if end_state != (0, 0):
        errors.append(f"busy or valid at the end: {end_state}")

    print(f"{len(records)} records, {len(taps)} tap records, {len(marks['restart'])} restarts, "
          f"{len(marks['run_end'])} run ends, {len(responses)} table responses")
    for line in errors[:20]:
        print("ERROR", line)
    print(("PASS" if not errors else "FAIL") + f" filterbank LOG2_POINTS={args.log2_points}")
    return 0 if not errors else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "check"])
    parser.add_argument("--log2-points", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors")
    parser.add_argument("--expected")
    parser.add_argument("--output")
    args = parser.parse_args()
    if args.mode == "generate":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
