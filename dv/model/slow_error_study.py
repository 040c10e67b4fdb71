#!/usr/bin/env python3
"""Slow part of the DATA slicer error of a link dump: share of its power in the 128-symbol mean.

For white errors the share is about 1/128 (0.8 %). The error is rebuilt from
the soft values (s4.7) and codes of the second half of DATA, as the testbench
measures the slicer SNR.

python3 dv/model/slow_error_study.py build/test/<test>/link_dump.txt [--span 128]
"""

import argparse
import sys

import numpy as np

import abt_model

SOFT_FRAC = 7


def slow_share(error, span):
    """Share of the error power in the mean over non-overlapping spans, largest mean and its kurtosis."""
    count = len(error) // span
    means = error[: count * span].reshape(count, span).mean(axis=1)
    power = np.mean(error[: count * span] ** 2)
    share = np.mean(means**2) / power
    centred = means - means.mean()
    kurtosis = np.mean(centred**4) / np.mean(centred**2) ** 2
    return share, float(np.max(np.abs(means))), float(kurtosis)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="link_dump.txt of a link test")
    parser.add_argument("--span", type=int, default=128)
    args = parser.parse_args(argv)

    dump = abt_model.load_dump(args.dump)
    if "soft" not in dump:
        print("the dump has no soft values", file=sys.stderr)
        return 1
    lines = np.nonzero(dump["states"] == abt_model.ST_DATA)[0]
    lines = lines[len(lines) // 2 :]
    print(f"{len(lines)} DATA symbols, mean over {args.span}")
    print("pair  share %  largest mean  kurtosis of the means")
    for pair in range(abt_model.NUM_PAIRS):
        soft = dump["soft"][pair, lines] / 2.0**SOFT_FRAC
        level = 2.0 * dump["code"][pair, lines] - 15.0
        share, largest, kurtosis = slow_share(soft - level, args.span)
        print(f"{pair:4}  {100 * share:7.2f}  {largest:12.3f}  {kurtosis:8.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
