#!/usr/bin/env python3
"""Measures the stated targets on the RTL through the testbench monitors."""
import argparse
import os
import re
import subprocess
import sys

import numpy as np

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..'))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
sys.path.insert(0, os.path.join(ROOT, 'scripts'))

import gen_case  # noqa: E402
import targets as model_targets  # noqa: E402
from kfs_model import adc, config, control, floatref, scenario, sk_math  # noqa: E402
from kfs_model.common import Sizes  # noqa: E402

SK_M = 16
SK_FALSE_ALARM = 0.01
SIMULATION_FAILURES = []


# STIMULUS
def write_case(outdir, build, seed):
    """Writes a case directory from a Scenario set up by build(p); rings stay disabled."""
    p = scenario.Scenario()
    p.seed(seed)
    build(p)
    case = p.build()
    sizes = Sizes(case['log2_points'])
    plan = control.plan(case, sizes)
    x, y, valid = adc.build_stream(case['adc'], plan.cycles, case['seed'])
    os.makedirs(outdir, exist_ok=True)
    adc.write_hex(os.path.join(outdir, 'adc.hex'), x, y, valid)
    # Target runs read the monitors only, so both rings stay disabled
    ring_controls = (0x300, 0x340)
    timeline = [entry for entry in plan.timeline
                if not (entry[1] == 'W' and entry[2] in ring_controls)]
    gen_case.write_apb(os.path.join(outdir, 'apb.txt'), timeline)
    for name in ('pps.txt', 'expected_ring0.txt', 'expected_ring1.txt', 'expected_stats.txt',
                 'expected_diode.txt'):
        open(os.path.join(outdir, name), 'w').close()
    gen_case.write_irq(os.path.join(outdir, 'expected_irq.txt'), plan, sizes)
    with open(os.path.join(outdir, 'tb.cfg'), 'w') as f:
        f.write('log2_points=%d\ncycles=%d\nseed=%d\n' % (case['log2_points'], plan.cycles, seed))
        f.write('ring0_base=0\nring0_size=0\nring1_base=0\nring1_size=0\n')
        f.write('watchdog_cycles=%d\n' % (plan.cycles + 1))
    return x, y, plan


def simulate(binary, outdir, seed, dumps):
    args = [binary, '+case_dir=' + outdir, '+verilator+rand+reset+2', '+verilator+seed+%d' % seed]
    args += ['+%s_dump=%s' % (name, os.path.join(outdir, name + '.txt')) for name in dumps]
    args += os.environ.get('KFS_TB_PLUSARGS', '').split()
    with open(os.path.join(outdir, 'sim.log'), 'w') as log:
        status = subprocess.call(args, stdout=log, stderr=subprocess.STDOUT)
    text = open(os.path.join(outdir, 'sim.log')).read()
    if status != 0 or '\nPASS' not in '\n' + text:
        # The figure is still measured from the dumps, and the run counts as a miss
        SIMULATION_FAILURES.append(os.path.join(outdir, 'sim.log'))
    return text


# MONITOR FILES
def unpack(words, lane, width, per_word):
    """Fields of lane `lane` from each packed word, most significant field first."""
    out = []
    element_width = width * per_word
    for word in words:
        element = (word >> (lane * element_width)) & ((1 << element_width) - 1)
        for field in reversed(range(per_word)):
            out.append((element >> (field * width)) & ((1 << width) - 1))
    return out


def read_frames(path, channels, width, fields):
    """Returns {spectrum: array (channels, fields)} of complete frames in a monitor dump."""
    frames = {}
    current = None
    rows = []

    def close():
        if current is not None and len(rows) == channels:
            frames[current] = np.array(rows, dtype=np.int64)

    with open(path) as f:
        for line in f:
            if line.startswith('F '):
                close()
                current = int(line.split()[1], 16)
                rows = []
                continue
            words = [int(word, 16) for word in line.split()]
            per_word = fields // len(words)
            for lane in range(4):
                rows.append(unpack(words, lane, width, per_word))
    close()
    return frames


def stokes_frames(path, channels):
    """XX, YY (unsigned) and Re XY, Im XY (signed) per channel."""
    raw = read_frames(path, channels, 16, 4)
    out = {}
    for spectrum, values in raw.items():
        values = values.copy()
        for column in (2, 3):
            values[:, column] = np.where(values[:, column] >= 1 << 15, values[:, column] - (1 << 16),
                                         values[:, column])
        out[spectrum] = values
    return out


def separate_frames(path, channels):
    """X re, X im, Y re, Y im per channel, 18-bit signed."""
    raw = read_frames(path, channels, 18, 4)
    return {spectrum: np.where(values >= 1 << 17, values - (1 << 18), values)
            for spectrum, values in raw.items()}


# ALIGNMENT
def float_powers(x, y, points, first_sample, spectra):
    """Float64 Stokes of `spectra` spectra whose PFB window ends at frame k, k = 3, 4, ..."""
    count = spectra + 3
    frames_x = floatref.frames_of(x[first_sample:first_sample + count * points], points)
    frames_y = floatref.frames_of(y[first_sample:first_sample + count * points], points)
    vx, vy = floatref.channels(frames_x, frames_y, floatref.prototype(int(np.log2(points))))
    return floatref.stokes(vx, vy)


def align(rtl, x, y, points, scale, nominal_cycle, search=24):
    """Finds the sample offset and spectrum of the first RTL spectrum by the smallest error."""
    first = min(rtl)
    best = None
    for cycle in range(max(nominal_cycle - search, 0), nominal_cycle + search + 1):
        for lead in range(0, 4):
            start = (cycle + lead * points // 8) * 8
            if start + 4 * points > len(x):
                continue
            reference = float_powers(x, y, points, start, 1)[0] * scale
            error = floatref.normalized_error_db(rtl[first][:, 0].astype(float), reference[:, 0])
            if best is None or error < best[0]:
                best = (error, start)
    return best[1]


# TARGETS
def white_noise_and_sk(binary, outdir, log2_points, spectra):
    points = 1 << log2_points
    stokes_shift = model_targets.white_shift(log2_points)
    t_lo, t_hi = sk_math.thresholds(SK_FALSE_ALARM, SK_M)

    def build(p):
        p.size(log2_points)
        p.noise(20.0)
        p.configure(0, stokes_shift=stokes_shift, sk_m=SK_M, sk_s2_shift=sk_math.s2_shift_min(SK_M),
                    sk_t_lo=t_lo, sk_t_hi=t_hi, integ_length=64)
        p.start(8)
        p.run((spectra + 3 + 64 + 4) * points // 8)

    x, y, plan = write_case(outdir, build, 21)
    log = simulate(binary, outdir, 21, ['stokes'])
    x = x.reshape(-1).astype(np.int64)
    y = y.reshape(-1).astype(np.int64)
    rtl = stokes_frames(os.path.join(outdir, 'stokes.txt'), points // 2)
    if not rtl:
        raise RuntimeError('no Stokes spectra dumped')
    scale = floatref.power_scale(log2_points, config.DEFAULTS['fft_shift'], stokes_shift)
    start = align(rtl, x, y, points, scale, plan.offset + 8)
    print('white noise: spectrum %d of the RTL aligned with sample %d of the stimulus'
          % (min(rtl), start))
    first = min(rtl)
    used = sorted(rtl)[:spectra]
    reference = float_powers(x, y, points, start, len(used)) * scale
    worst = max(floatref.normalized_error_db(rtl[s][:, pol].astype(float), reference[i][:, pol])
                for i, s in enumerate(used) if s - first == i for pol in (0, 1))
    mean = np.mean([rtl[s][:, :2].mean() for s in used])

    evaluated = flagged = 0
    for line in log.splitlines():
        if line.startswith('SK monitor:'):
            words = line.split()
            evaluated, flagged = int(words[2]), int(words[6])
    rate = flagged / evaluated if evaluated else float('nan')
    return worst, mean, len(used), rate, evaluated, (t_lo, t_hi)


def two_tone(binary, outdir, log2_points, spectra):
    points = 1 << log2_points

    def build(p):
        p.size(log2_points)
        p.tone(0.1285, 100.0, shared=True)
        p.tone(0.256, 0.1, shared=True, phase=1.0)
        p.configure(0, fft_shift=(1 << log2_points) - 1, stokes_shift=0)
        p.start(8)
        p.run((spectra + 3 + 4) * points // 8)

    x, y, plan = write_case(outdir, build, 22)
    simulate(binary, outdir, 22, ['stokes'])
    x = x.reshape(-1).astype(np.int64)
    y = y.reshape(-1).astype(np.int64)
    rtl = stokes_frames(os.path.join(outdir, 'stokes.txt'), points // 2)
    scale = floatref.power_scale(log2_points, (1 << log2_points) - 1, 0)
    start = align(rtl, x, y, points, scale, plan.offset + 8)
    used = sorted(rtl)[:spectra]
    reference = float_powers(x, y, points, start, len(used)) * scale
    weak = int(round(0.256 * points))
    measured = sum(float(rtl[s][weak, 0]) for s in used)
    expected = float(reference[:len(used), weak, 0].sum())
    weakest = min(int(rtl[s][weak, 0]) for s in used)
    return 10 * np.log10(measured / expected), weakest, len(used)


def x_only(binary, outdir, log2_points, spectra):
    points = 1 << log2_points

    def build(p):
        p.size(log2_points)
        p.noise(20.0, pols='x')
        p.start(8)
        p.run((spectra + 3 + 4) * points // 8)

    write_case(outdir, build, 23)
    simulate(binary, outdir, 23, ['separate'])
    frames = separate_frames(os.path.join(outdir, 'separate.txt'), points // 2)
    if not frames:
        raise RuntimeError('no separated spectra dumped')
    values = np.stack([frames[s] for s in sorted(frames)]).astype(np.float64)
    x_power = np.sum(values[..., 0] ** 2 + values[..., 1] ** 2)
    y_power = np.sum(values[..., 2] ** 2 + values[..., 3] ** 2)
    return 10 * np.log10(max(y_power, 1e-30) / x_power), len(frames)


def no_drop(binary, outdir, log2_points):
    """Plays the full-rate case and reads its scoreboard and drop counters."""
    name = 'full_rate_full_size' if log2_points == 17 else 'full_rate'
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, 'gen.log'), 'w') as log:
        if subprocess.call([sys.executable, os.path.join(ROOT, 'dv', 'model', 'gen_case.py'), name,
                            outdir], stdout=log, stderr=subprocess.STDOUT) != 0:
            raise RuntimeError('generator failed for %s' % name)
    case = scenario.load(name)
    if case['log2_points'] != log2_points:
        raise RuntimeError('%s is a case for LOG2_POINTS %d' % (name, case['log2_points']))
    text = simulate(binary, outdir, case['seed'], [])
    counters = {m.group(1): int(m.group(2))
                for m in re.finditer(r'^counter (\w+) = (\d+)$', text, re.MULTILINE)}
    rings = {int(m.group(1)): [int(m.group(k)) for k in (2, 3, 4)]
             for m in re.finditer(r'^ring ([01]): (\d+) expected, (\d+) published, (\d+) matched',
                                  text, re.MULTILINE)}
    peak = re.search(r'peak (\d+) outstanding', text)
    if len(rings) != 2 or 'STAT_DROPPED0' not in counters or 'STAT_DROPPED1' not in counters \
            or peak is None:
        raise RuntimeError('no scoreboard summary or drop counters in %s/sim.log' % outdir)
    return name, rings, counters['STAT_DROPPED0'], counters['STAT_DROPPED1'], int(peak.group(1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--log2-points', type=int, default=17)
    parser.add_argument('--spectra', type=int, default=64)
    parser.add_argument('--binary')
    args = parser.parse_args()
    size = args.log2_points
    binary = args.binary or os.path.join(ROOT, 'build', 'top', 'obj_rtl_%d' % size, 'Vkfs_tb_top')
    out = os.path.join(ROOT, 'build', 'top', 'targets_%d' % size)
    misses = 0
    print('Targets measured on the RTL at LOG2_POINTS = %d' % size)

    try:
        worst, mean, count, rate, evaluated, limits = white_noise_and_sk(
            binary, os.path.join(out, 'white_noise'), size, min(args.spectra, 16))
        ok = worst < -60.0
        misses += not ok
        print('white noise 20 LSB rms, worst per-spectrum XX/YY power error %.1f dB over %d '
              'spectra (mean power %.0f LSB), requirement below -60 dB: %s'
              % (worst, count, mean, 'PASS' if ok else 'FAIL'))
        ok = evaluated > 0 and abs(rate - SK_FALSE_ALARM) <= 0.25 * SK_FALSE_ALARM
        misses += not ok
        print('SK on Gaussian noise, M = %d, thresholds %d and %d for %.3f: flagged fraction %.4f '
              'of %d channel blocks, requirement within 25%%: %s'
              % (SK_M, limits[0], limits[1], SK_FALSE_ALARM, rate, evaluated,
                 'PASS' if ok else 'FAIL'))
    except RuntimeError as error:
        misses += 2
        print('white noise and SK: FAIL (%s)' % error)

    try:
        difference, weakest, count = two_tone(binary, os.path.join(out, 'two_tone'), size,
                                              args.spectra)
        ok = abs(difference) <= 0.2 and weakest >= 100
        misses += not ok
        print('two-tone, weak channel after %d spectra %+.3f dB from float64 (weakest reading %d '
              'LSB), requirement within 0.2 dB: %s'
              % (count, difference, weakest, 'PASS' if ok else 'FAIL'))
    except RuntimeError as error:
        misses += 1
        print('two-tone: FAIL (%s)' % error)

    try:
        leakage, count = x_only(binary, os.path.join(out, 'x_only'), size, min(args.spectra, 8))
        ok = leakage <= -80.0
        misses += not ok
        print('X-only input, Y power at the separation output %.1f dB relative to X over %d '
              'spectra, requirement at least 80 dB down: %s'
              % (leakage, count, 'PASS' if ok else 'FAIL'))
    except RuntimeError as error:
        misses += 1
        print('X-only: FAIL (%s)' % error)

    try:
        name, rings, dropped0, dropped1, peak = no_drop(binary, os.path.join(out, 'no_drop'), size)
        integrations = rings[0][2]
        ok = (dropped0 == 0 and dropped1 == 0 and integrations >= 3
              and all(rings[r][0] == rings[r][1] == rings[r][2] for r in (0, 1)))
        misses += not ok
        print('full rate (%s: filterbank C = 1, S = 1, 8 bits, L = 64, ready low 40%%, responses '
              'up to 768 cycles late): ring 0 %d of %d records matched, ring 1 %d of %d, '
              'dropped %d and %d, peak %d bursts outstanding, requirement no drop over three '
              'integrations: %s'
              % (name, rings[0][2], rings[0][0], rings[1][2], rings[1][0], dropped0, dropped1,
                 peak, 'PASS' if ok else 'FAIL'))
    except RuntimeError as error:
        misses += 1
        print('full rate: FAIL (%s)' % error)

    for log in SIMULATION_FAILURES:
        misses += 1
        print('simulation reported errors: FAIL (log in %s)' % log)
    sys.exit(1 if misses else 0)


if __name__ == '__main__':
    main()
