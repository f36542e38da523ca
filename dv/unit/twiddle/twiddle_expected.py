#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "fft"))
import fft_model  # noqa: E402


def main():
    log2_points = int(sys.argv[1])
    re, im = fft_model.twiddle(log2_points, np.arange(1 << log2_points))
    lines = [f"{int(a) & 0xFFFF:04x}{int(b) & 0xFFFF:04x}" for a, b in zip(re, im)]
    pathlib.Path(sys.argv[2]).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
