#!/usr/bin/env python3
import argparse
import sys

import numpy as np

TAPS = 4
COEF_W = 18
BLACKMAN_HARRIS = (0.35875, 0.48829, 0.14127, 0.01168)


def prototype(log2_points):
    points = 1 << log2_points
    length = TAPS * points
    n = np.arange(length, dtype=np.float64)
    phase = 2.0 * np.pi * n / (length - 1)
    window = (BLACKMAN_HARRIS[0] - BLACKMAN_HARRIS[1] * np.cos(phase)
              + BLACKMAN_HARRIS[2] * np.cos(2 * phase) - BLACKMAN_HARRIS[3] * np.cos(3 * phase))
    return np.sinc((n - (length - 1) / 2.0) / points) * window


def quantize(h):
    # 1.0 is 2^17, and the peak just below it rounds up to 2^17, so the clip
    # keeps it at the largest stored value
    top = (1 << (COEF_W - 1)) - 1
    return np.clip(np.round(h * (1 << (COEF_W - 1))), -top, top).astype(np.int64)


def write_order(log2_points):
    """Table indices row by row, so tap 1 lane 7 closes every staging row."""
    points = 1 << log2_points
    order = []
    for row in range(points // 8):
        order += [8 * row + lane for lane in range(8)]
        order += [points + 8 * row + lane for lane in range(8)]
    return order


def stored_half(log2_points):
    points = 1 << log2_points
    return quantize(prototype(log2_points))[:2 * points]


def main():
    parser = argparse.ArgumentParser(description='Writes the stored half of the default PFB prototype.')
    parser.add_argument('log2_points', type=int)
    parser.add_argument('output', nargs='?', default='-')
    args = parser.parse_args()
    values = stored_half(args.log2_points)
    text = ''.join('%05X\n' % (int(v) & ((1 << COEF_W) - 1)) for v in values)
    if args.output == '-':
        sys.stdout.write(text)
    else:
        with open(args.output, 'w') as f:
            f.write(text)


if __name__ == '__main__':
    main()
