#!/usr/bin/env python3
import argparse
import math
import os

import numpy as np

LANES = 8
LATENCY = 8  # pin beat to ingress output
SEED_STEP = 0x1234567
TABLE_HISTOGRAM = 2
RAM_READ_LATENCY = 3
HISTOGRAM_ANSWER = RAM_READ_LATENCY + 1  # request seen to done
HISTOGRAM_DRAIN = RAM_READ_LATENCY + 4  # cycles after the last program beat
TABLE_PFB_COEF = 0

SINE = [round(2047 * math.sin(2 * math.pi * (j + 0.5) / 1024)) for j in range(256)]


# STIMULUS

class Stimulus:
    """Per-cycle input values, changed from a given cycle onwards."""

    FIELDS = ("x_data", "x_valid", "y_data", "y_valid", "start", "stop", "armed",
              "commit_spectrum", "pps", "offset", "source_enable", "tone_step",
              "tone_amplitude", "noise_amplitude", "diode_enable", "diode_period",
              "diode_on", "diode_settle", "align_enable", "overrange_level",
              "histogram_start", "histogram_cycles", "req_valid", "req_write", "req_table",
              "req_index", "reset")

    def __init__(self, cycles):
        self.cycles = cycles
        self.x = np.zeros((cycles, LANES), dtype=np.int64)
        self.y = np.zeros((cycles, LANES), dtype=np.int64)
        self.values = {name: np.zeros(cycles, dtype=np.int64) for name in self.FIELDS
                       if name not in ("x_data", "y_data")}

    def set_from(self, cycle, **fields):
        for name, value in fields.items():
            self.values[name][cycle:] = value

    def pulse(self, cycle, name):
        self.values[name][cycle] = 1

    def __getitem__(self, name):
        return self.values[name]


def lanes_word(samples):
    word = 0
    for lane, value in enumerate(samples):
        word |= (int(value) & 0xFF) << (8 * lane)
    return word


# SOURCE

class Source:
    def __init__(self):
        self.base = 0
        self.lfsr = [SEED_STEP * (k + 1) % (1 << 31) for k in range(2 * LANES)]

    def restart(self):
        self.__init__()

    @staticmethod
    def lfsr_step8(state):
        for _ in range(8):
            state = ((state << 1) | (((state >> 30) ^ (state >> 27)) & 1)) & ((1 << 31) - 1)
        return state

    def beat(self, step, tone_amplitude, noise_amplitude):
        out = [[0] * LANES, [0] * LANES]
        for lane in range(LANES):
            phase = (self.base + lane * step) % (1 << 32)
            index = phase >> 22
            j = (255 - (index & 255)) if index & 256 else (index & 255)
            tone = (tone_amplitude * SINE[j] + 1024) >> 11
            if index & 512:
                tone = -tone
            for pol in range(2):
                k = pol * LANES + lane
                self.lfsr[k] = self.lfsr_step8(self.lfsr[k])
                u = self.lfsr[k] & 0xFF
                if u >= 128:
                    u -= 256
                noise = (noise_amplitude * u + 64) >> 7
                out[pol][lane] = max(-128, min(127, tone + noise))
        self.base = (self.base + 8 * step) % (1 << 32)
        return out


# MODEL

def model(stim, log2_points):
    frame_cycles = 1 << (log2_points - 3)
    v_max = stim.cycles
    s = stim

    exp = {name: np.zeros(v_max + LATENCY + HISTOGRAM_ANSWER, dtype=object) for name in (
        "valid", "start", "end", "x", "y", "tag", "status", "zero", "running", "spectrum",
        "commit_taken", "config_count", "noise_diode", "pattern_error", "overrange",
        "rsp_done", "rsp_error", "rsp_rdata")}
    for name in exp:
        exp[name][:] = 0

    running = False
    stop_pending = False
    cycle = 0
    next_spectrum = 0
    count = 0
    zero_acc = False
    copy = {}
    phase = 0
    state = False
    remaining = 0
    beat_state = False
    source = Source()
    locked = [False, False]
    reference = [0, 0]
    last_decision = -100
    masked = -1  # pin beat registered during reset

    for v in range(v_max):
        if s["reset"][v]:
            running = False
            stop_pending = False
            cycle = 0
            next_spectrum = 0
            count = 0
            zero_acc = False
            copy = {}
            phase = 0
            state = False
            remaining = 0
            locked = [False, False]
            reference = [0, 0]
            last_decision = -100
            masked = v
            for name in ("valid", "start", "end", "x", "y", "tag", "status", "zero",
                         "noise_diode", "pattern_error", "overrange"):
                exp[name][v:] = 0
            continue
        exp["config_count"][v] = count
        t = v - 1
        live_pins = t >= 0 and t != masked
        start_q = live_pins and s["start"][t]
        stop_q = live_pins and s["stop"][t]
        begin = start_q and not running
        beat_valid = begin or running
        c = 0 if begin else cycle
        frame_start = beat_valid and c == 0
        frame_end = beat_valid and c == frame_cycles - 1
        spectrum = 0 if begin else next_spectrum
        commit_hit = frame_start and s["armed"][v] and s["commit_spectrum"][v] == spectrum
        load = frame_start and (begin or commit_hit)

        if frame_start:
            exp["spectrum"][v] = spectrum + 1
        elif running:
            exp["spectrum"][v] = next_spectrum
        exp["commit_taken"][v] = int(commit_hit)

        if load:
            copy = {name: int(s[name][v]) for name in (
                "source_enable", "tone_step", "tone_amplitude", "noise_amplitude",
                "diode_enable", "diode_period", "diode_on", "diode_settle")}
        if begin:
            source.restart()

        # Diode
        if frame_start:
            if load:
                phase = 0
            else:
                phase = phase + 1 if phase + 1 < copy["diode_period"] else 0
            new_state = bool(copy["diode_enable"]) and copy["diode_period"] != 0 \
                and phase < copy["diode_on"]
            previous = False if begin else state
            if new_state != previous:
                remaining = 3 + copy["diode_settle"]
            elif remaining > 0:
                remaining -= 1
            state = new_state
            transition = remaining > 0
        beat_state = beat_valid and state
        exp["noise_diode"][v + 1] = int(beat_state)
        if beat_valid:
            last_decision = v
        exp["running"][v] = int(v - last_decision <= 7)

        # Beat
        if beat_valid:
            source_samples = source.beat(copy["tone_step"], copy["tone_amplitude"],
                                         copy["noise_amplitude"])
            zero = (not (s["x_valid"][t] and s["y_valid"][t])) and not copy["source_enable"]
            zero_now = zero or (not frame_start and zero_acc)
            zero_acc = zero_now
            if zero:
                x = [0] * LANES
                y = [0] * LANES
            elif copy["source_enable"]:
                x, y = source_samples
            else:
                x = list(s.x[t])
                y = list(s.y[t])
            o = v + LATENCY - 1
            exp["valid"][o] = 1
            exp["start"][o] = int(frame_start)
            exp["end"][o] = int(frame_end)
            exp["x"][o] = x
            exp["y"][o] = y
            exp["zero"][o] = int(zero)
            if frame_start:
                exp["tag"][o] = (spectrum, int(s["pps"][t]), int(s["offset"][t]),
                                 (count + 1) & 0xFFFF if load else count, int(state))
            if frame_end:
                exp["status"][o] = (int(zero_now), int(transition))

        # Pattern check on the registered pins
        if live_pins:
            error = False
            for pol, (data, valid) in enumerate(((s.x[t], s["x_valid"][t]),
                                                  (s.y[t], s["y_valid"][t]))):
                if not s["align_enable"][v]:
                    locked[pol] = False
                elif valid:
                    values = [int(d) & 0xFF for d in data]
                    if locked[pol] and any(values[l] != (reference[pol] + 8 + l) & 0xFF
                                           for l in range(LANES)):
                        error = True
                    locked[pol] = True
                    reference[pol] = values[0]
            exp["pattern_error"][v + 1] = int(error)

        # State update
        last = frame_end and (stop_pending or stop_q)
        if beat_valid:
            cycle = (c + 1) % frame_cycles
        if begin:
            running = True
            stop_pending = False
        if beat_valid and stop_q:
            stop_pending = True
        if last:
            running = False
            stop_pending = False
        if frame_start:
            next_spectrum = spectrum + 1
            if load:
                count = (count + 1) & 0xFFFF

    # Overrange, one cycle after the beat leaves
    for v in range(v_max):
        if exp["valid"][v] and not exp["zero"][v] and not s["reset"][v + 1]:
            level = int(s["overrange_level"][v])
            exp["overrange"][v + 1] = sum(abs(int(a)) >= level for a in exp["x"][v]) + \
                sum(abs(int(a)) >= level for a in exp["y"][v])

    histogram_model(s, exp, v_max)
    return exp


def histogram_model(s, exp, v_max):
    bins = np.zeros((2, 256), dtype=np.int64)
    active = False
    beat = 0
    length = 0
    drain_until = -1
    request_seen = False
    for v in range(v_max):
        if s["reset"][v]:
            bins[:] = 0
            active = False
            drain_until = -1
            request_seen = False
            continue
        # Table request seen in this cycle and answered HISTOGRAM_ANSWER cycles later
        if s["req_valid"][v] and not request_seen:
            request_seen = True
            if s["req_table"][v] == TABLE_HISTOGRAM:
                index = int(s["req_index"][v])
                refused = bool(s["req_write"][v]) or index >= 512 or active or v <= drain_until
                exp["rsp_done"][v + HISTOGRAM_ANSWER] = 1
                exp["rsp_error"][v + HISTOGRAM_ANSWER] = int(refused)
                if not refused:
                    exp["rsp_rdata"][v + HISTOGRAM_ANSWER] = int(bins[index >> 8][index & 255])
        if not s["req_valid"][v]:
            request_seen = False
        # Program
        if s["histogram_start"][v]:
            bins[:] = 0
            length = int(s["histogram_cycles"][v])
            active = length != 0
            beat = 0
            drain_until = -1
            continue
        if active and exp["valid"][v]:
            if beat % 2 == 0 and not exp["zero"][v]:
                lane = (beat // 2) % LANES
                for pol, samples in enumerate((exp["x"][v], exp["y"][v])):
                    b = int(samples[lane]) + 128
                    bins[pol][b] = min(bins[pol][b] + 1, (1 << 32) - 1)
            beat += 1
            if beat == length:
                active = False
                drain_until = v + HISTOGRAM_DRAIN
    return bins


# SCENARIO

def scenario(log2_points, seed):
    rng = np.random.default_rng(seed)
    frame_cycles = 1 << (log2_points - 3)
    cycles = 48 * frame_cycles + 4000
    st = Stimulus(cycles)
    st.x[:] = rng.integers(-128, 128, (cycles, LANES))
    st.y[:] = rng.integers(-128, 128, (cycles, LANES))
    st.set_from(0, x_valid=1, y_valid=1, overrange_level=100, pps=7, offset=0)
    for v in range(cycles):
        st["offset"][v] = (8 * v) & 0xFFFFFFFF
        st["pps"][v] = 7 + v // 1000

    # Runs of equal samples for the histogram forwarding
    for v in range(200, 200 + 3 * frame_cycles):
        value = int(rng.integers(-128, 128)) if (v // 7) % 2 == 0 else -5
        st.x[v, :] = value
        st.y[v, :] = -value if value != -128 else 127

    requests = []

    def request(v, write=0, table=TABLE_HISTOGRAM, index=0):
        requests.append((v, write, table, index))

    # Table path while idle, before any program
    request(10, index=5)
    request(16, index=512)
    request(22, write=1, index=3)
    request(28, table=TABLE_PFB_COEF, index=3)

    # Run A: ADC data, diode running, commit at spectrum 5
    t_a = 100
    st.set_from(0, diode_enable=1, diode_period=4, diode_on=2, diode_settle=1)
    st.pulse(t_a, "start")
    st.pulse(40, "stop")  # stop while stopped does nothing
    fc = frame_cycles
    st["x_valid"][t_a + 1 * fc + 2] = 0
    st["y_valid"][t_a + 3 * fc + fc - 1] = 0
    st["x_valid"][t_a + 6 * fc + 64:t_a + 6 * fc + 67] = 0
    st["y_valid"][t_a + 6 * fc + 64:t_a + 6 * fc + 67] = 0
    st.set_from(t_a + 8, histogram_cycles=4 * fc + 37)
    st.pulse(t_a + 8, "histogram_start")
    request(t_a + 30, index=300)  # refused while the program runs
    arm_a = t_a + 3 * fc + 10
    st.set_from(arm_a, armed=1, commit_spectrum=5, diode_period=3, diode_on=1, diode_settle=0)
    st.set_from(t_a + 5 * fc + 2, armed=0)
    st.set_from(t_a + 5 * fc + 20, overrange_level=127)
    st.pulse(t_a + 9 * fc + 40, "stop")
    end_a = t_a + 10 * fc  # first pin beat after run A

    # Run B: test source started on the first free beat, commit at spectrum 2
    t_b = end_a
    st.set_from(t_b - 5, source_enable=1, tone_step=0x0123_4567, tone_amplitude=90,
                noise_amplitude=35, diode_enable=0)
    st.pulse(t_b, "start")
    st.pulse(t_b + 2 * fc + 5, "start")  # ignored while running
    st.set_from(t_b + fc + 3, armed=1, commit_spectrum=2, tone_step=0xF000_0001,
                tone_amplitude=255, noise_amplitude=255)
    st.set_from(t_b + 2 * fc + 3, armed=0)
    st.set_from(t_b + 3 * fc + 3, armed=1, commit_spectrum=1)  # already passed
    st.set_from(t_b + 4 * fc + 10, armed=0, overrange_level=0)
    st["x_valid"][t_b + 10:t_b + 20] = 0  # ignored with the source on
    st.pulse(t_b + 5 * fc - 1, "stop")  # on the last beat of spectrum 4
    end_b = t_b + 5 * fc

    # Run C: armed for spectrum 0, start and stop together
    t_c = end_b + 50
    st.set_from(end_b + 10, source_enable=0, armed=1, commit_spectrum=0, diode_enable=1,
                diode_period=1, diode_on=1, diode_settle=2, overrange_level=100)
    st.pulse(t_c, "start")
    st.pulse(t_c, "stop")
    st.set_from(t_c + 2, armed=0)
    end_c = t_c + fc

    # Alignment pattern on the pins while stopped
    t_p = end_c + 40
    st.set_from(t_p + 1, align_enable=1)  # decides pin beat t_p first
    n = [0, 0]
    for v in range(t_p, t_p + 200):
        st["x_valid"][v] = 0 if v % 13 == 5 else 1
        st["y_valid"][v] = 0 if v % 17 == 3 else 1
        for pol, data, valid in ((0, st.x, st["x_valid"]), (1, st.y, st["y_valid"])):
            if valid[v]:
                data[v, :] = [(n[pol] + l) & 0xFF for l in range(LANES)]
                n[pol] += 8
    for v in range(t_p, t_p + 200):
        for pol in range(2):
            data = st.x if pol == 0 else st.y
            data[v, :] = [(int(a) + 128) % 256 - 128 for a in data[v]]
    st.x[t_p + 40, 3] ^= 4        # one bad lane, one error
    st.y[t_p + 80, 0] ^= 1        # bad byte 0, two errors
    st.x[t_p + 120:, :] = ((st.x[t_p + 120:, :] + 8 + 128) % 256) - 128  # slip, one error
    st.set_from(t_p + 150, align_enable=0)
    st.set_from(t_p + 155, align_enable=1)
    st.set_from(t_p + 200, align_enable=0)

    # Histogram readout after the program
    v = t_p + 220
    for index in range(512):
        request(v, index=index)
        v += HISTOGRAM_ANSWER + 2
    request(v, index=0)
    # A second program with an empty length reads back zeros
    st.pulse(v + 8, "histogram_start")
    st.set_from(v + 8, histogram_cycles=0)
    request(v + 12, index=128)

    # Run D cut by a reset while a program counts, then a read and a start in
    # the first cycles after the reset
    t_d = v + 30
    st.set_from(t_d - 5, diode_enable=1, diode_period=2, diode_on=1, diode_settle=0)
    st.pulse(t_d, "start")
    st.pulse(t_d + 10, "histogram_start")
    st.set_from(t_d + 10, histogram_cycles=1000)
    release = t_d + 2 * fc + 53
    st["reset"][release - 3:release] = 1
    request(release, index=200)
    st.pulse(release + 1, "start")
    st.pulse(release + 1 + fc + 7, "stop")
    v = release + 3 * fc
    assert v + 40 < cycles

    # A request is held until its done and dropped for a cycle after it
    hold = HISTOGRAM_ANSWER + 1
    for v0, write, table, index in requests:
        st["req_valid"][v0:v0 + hold] = 1
        st["req_write"][v0:v0 + hold] = write
        st["req_table"][v0:v0 + hold] = table
        st["req_index"][v0:v0 + hold] = index
    return st, v + 40


# FILES

def write_files(st, exp, cycles, out):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "stimulus.hex"), "w") as f:
        for v in range(cycles):
            fields = [lanes_word(st.x[v]), lanes_word(st.y[v])]
            fields += [int(st[name][v]) & 0xFFFFFFFFFFFF for name in Stimulus.FIELDS
                       if name not in ("x_data", "y_data")]
            f.write(" ".join(format(x, "x") for x in fields) + "\n")
    with open(os.path.join(out, "expected.hex"), "w") as f:
        for v in range(cycles):
            tag = exp["tag"][v] if exp["tag"][v] else (0, 0, 0, 0, 0)
            status = exp["status"][v] if exp["status"][v] else (0, 0)
            x = exp["x"][v] if exp["valid"][v] else [0] * LANES
            y = exp["y"][v] if exp["valid"][v] else [0] * LANES
            fields = [exp["valid"][v], exp["start"][v], exp["end"][v], lanes_word(x),
                      lanes_word(y), *tag, *status, exp["zero"][v], exp["running"][v],
                      exp["spectrum"][v], exp["commit_taken"][v], exp["config_count"][v],
                      exp["noise_diode"][v], exp["pattern_error"][v], exp["overrange"][v],
                      exp["rsp_done"][v], exp["rsp_error"][v], exp["rsp_rdata"][v]]
            f.write(" ".join(format(int(x), "x") for x in fields) + "\n")
    with open(os.path.join(out, "cycles.txt"), "w") as f:
        f.write(f"{cycles}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log2-points", type=int, default=10)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    st, cycles = scenario(args.log2_points, args.seed)
    exp = model(st, args.log2_points)
    write_files(st, exp, cycles, args.out)
    print(f"cycles {cycles}, beats {int(sum(exp['valid'][:cycles]))}, "
          f"spectra {int(sum(exp['end'][:cycles]))}, commits {int(sum(exp['commit_taken']))}, "
          f"pattern errors {int(sum(exp['pattern_error']))}, "
          f"zero-filled beats {int(sum(exp['zero'][:cycles]))}")


if __name__ == "__main__":
    main()
