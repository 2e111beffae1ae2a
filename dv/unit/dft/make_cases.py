#!/usr/bin/env python3
"""Write dv/tests/cases/dft_numpy.txt: DFT inputs and numpy.fft outputs.

Each case is a line "case N inverse" followed by N lines of input I, input Q,
output real and output imaginary part. The forward transform is numpy.fft.fft
and the inverse is N x numpy.fft.ifft, so that neither includes 1/N.
"""

import pathlib

import numpy as np

OUTPUT = pathlib.Path("dv/tests/cases/dft_numpy.txt")
CASES = [(12, 0, 11), (12, 1, 12), (60, 0, 13), (180, 1, 14), (384, 0, 15), (384, 1, 16)]


def main():
    lines = []
    for points, inverse, seed in CASES:
        rng = np.random.default_rng(seed)
        x = rng.integers(-32768, 32768, size=(points, 2))
        value = x[:, 0] + 1j * x[:, 1]
        y = np.fft.ifft(value) * points if inverse else np.fft.fft(value)
        lines.append(f"case {points} {inverse}")
        for (re, im), out in zip(x, y):
            lines.append(f"{re} {im} {out.real:.6f} {out.imag:.6f}")
        print(f"make_cases: N={points} {'inverse' if inverse else 'forward'} seed {seed}")
    OUTPUT.write_text("\n".join(lines) + "\n")
    print(f"make_cases: wrote {OUTPUT}")


if __name__ == "__main__":
    main()
