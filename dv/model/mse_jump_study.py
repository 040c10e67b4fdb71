#!/usr/bin/env python3
"""Scatter of the MSE averages of a healthy link in DATA, from a link test's dump.

The slicer error of every DATA symbol is rebuilt from the soft value and the decision of the
dump (link_dump.txt of a link test), wrapped to the modulo range, clipped and squared as the
equalizer does it. For each pair the script gives the long-term MSE, the highest short-term
MSE of exponential windows of 2^3 to 2^7 symbols, and the highest block MSE (the plain mean of
64 symbols) over every eighth window offset, with its largest ratio to the long-term MSE. The
first 8,192 DATA symbols are left out while the long-term MSE settles from its start value.

  python3 dv/model/mse_jump_study.py build/test/top_link_master_5g_long_s1/link_dump.txt
"""

import argparse

import numpy as np
from scipy.signal import lfilter

ST_DATA = 9
MSE_ONE = 65536
SETTLE = 8192
BLOCK = 64


def squares(dump):
    """u0.16 squares of the clipped s0.11 slicer error of every DATA symbol, (n, 4)."""
    data = dump[dump[:, 0] == ST_DATA]
    error = data[:, 9:13] / 128.0 - (2 * data[:, 13:17] - 15)
    error = (error + 16) % 32 - 16
    magnitude = np.clip(np.round(error * 2048), -2047, 2047)
    return np.floor(magnitude**2 / 64)


def average(x, shift, start):
    alpha = 2.0**-shift
    return lfilter([alpha], [1, alpha - 1], x, zi=[start * (1 - alpha)])[0]


def db(value):
    return 10 * np.log10(value / MSE_ONE)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dumps", nargs="+")
    args = parser.parse_args()
    for path in args.dumps:
        sq = squares(np.loadtxt(path, comments="#", dtype=np.int64))
        print(f"{path}: {len(sq)} DATA symbols")
        for pair in range(sq.shape[1]):
            x = sq[:, pair]
            start = x[:SETTLE].mean()
            long_term = np.floor(average(x, 13, start))
            short = {s: np.floor(average(x, s, start))[SETTLE:].max() for s in range(3, 8)}
            block_max = ratio_max = 0.0
            for offset in range(0, BLOCK, 8):
                count = (len(x) - offset) // BLOCK
                blocks = np.floor(x[offset : offset + count * BLOCK].reshape(count, BLOCK).sum(1) / BLOCK)
                reference = long_term[offset + BLOCK - 1 : offset + count * BLOCK : BLOCK]
                blocks, reference = blocks[SETTLE // BLOCK :], reference[SETTLE // BLOCK :]
                block_max = max(block_max, blocks.max())
                ratio_max = max(ratio_max, (blocks / reference).max())
            settled = long_term[SETTLE:]
            print(
                f"  pair {pair}: long-term 0x{int(settled.min()):04x} to 0x{int(settled.max()):04x}"
                f" ({db(settled.mean()):.1f} dB), block max 0x{int(block_max):04x}"
                f" ({db(block_max):.1f} dB, {ratio_max:.2f} times the long-term MSE), "
                + ", ".join(f"2^{s} max 0x{int(v):04x}" for s, v in short.items())
            )


if __name__ == "__main__":
    main()
