#!/usr/bin/env python3
"""Linear analysis of the FFE and DFE LMS start-up on the committed channels at 5G.

For each pair the script takes the least-squares FFE and DFE for ideal past
decisions at the decision delay of the initial main tap, and follows the mean
tap error of the decimated LMS from the unit impulse. The result is the MSE
that the loops would reach without gradient noise, so it is a bound on what a
step schedule can give.
"""

import argparse
import sys

import numpy as np

import gen_rxeq_vectors as ref

TRAIN_SYMBOLS = 50000
CHECKPOINTS = (50000, 100000, 200000, 262000)
# step shifts of the FFE and DFE, and the prefilter x(n) - a x(n-1) ahead of the FFE
VARIANTS = {
    "default": (11, 11, 0.0),
    "large DFE step": (11, 8, 0.0),
    "best steps": (10, 6, 0.0),
    "prefilter 0.875": (7, 5, 0.875),
}


def regression(plant, seed, prefilter):
    x, codes, _ = ref.plant_input(plant, np.random.default_rng(seed), TRAIN_SYMBOLS + 400)
    if prefilter:
        x = x - prefilter * np.concatenate([np.zeros((ref.NUM_PAIRS, 1)), x[:, :-1]], axis=1)
    a = np.where(codes > 7, ref.TRAIN_LEVEL, -ref.TRAIN_LEVEL)
    out = []
    for p in range(ref.NUM_PAIRS):
        delay = ref.FFE_MAIN + plant.cursor[p]
        n = np.arange(200, 200 + TRAIN_SYMBOLS)
        ffe_in = np.stack([x[p, n - k] for k in range(ref.FFE_TAPS)], axis=1) * ref.FFE_GAIN
        dfe_in = np.stack([a[p, n - delay - k] for k in range(1, ref.DFE_TAPS + 1)], axis=1)
        u = np.concatenate([ffe_in, -dfe_in], axis=1)
        target = a[p, n - delay]
        w, *_ = np.linalg.lstsq(u, target, rcond=None)
        out.append((u.T @ u / len(n), w, float(np.mean((u @ w - target) ** 2))))
    return out


def follow(r, w, jmin, mu_ffe, mu_dfe):
    """MSE of the mean LMS trajectory at the checkpoints, largest rate, slowest time constant."""
    # each tap is updated once in LMS_PHASES symbols; the DFE regressor is sign(a) = a / 9
    step = np.r_[np.full(ref.FFE_TAPS, 2.0**-mu_ffe / ref.LMS_PHASES / ref.FFE_GAIN),
                 np.full(ref.DFE_TAPS, 2.0**-mu_dfe / ref.LMS_PHASES / ref.TRAIN_LEVEL)]
    lam, vec = np.linalg.eig(step[:, None] * r)
    start = np.zeros(len(w))
    start[ref.FFE_MAIN] = 1.0
    coord = np.linalg.solve(vec, (start - w).astype(complex))
    mse = []
    for n in CHECKPOINTS:
        dev = (vec @ (coord * np.exp(-lam * n))).real
        mse.append(10 * np.log10(jmin + dev @ r @ dev))
    return mse, float(np.max(lam.real)), 1.0 / float(np.min(lam.real))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    for name in ("ref100m", "short10m"):
        plant = ref.Plant(name, "5g")
        base = None  # largest mode rate of the default steps on pair 0 of this channel
        for label, (mu_ffe, mu_dfe, prefilter) in VARIANTS.items():
            rows = regression(plant, args.seed, prefilter)
            for p, (r, w, jmin) in enumerate(rows):
                mse, rate, slowest = follow(r, w, jmin, mu_ffe, mu_dfe)
                if base is None:
                    base = rate
                print(f"{name:9} {label:16} pair {p}: optimum {10 * np.log10(jmin):6.1f} dB, "
                      + " ".join(f"{n}: {m:6.1f}" for n, m in zip(CHECKPOINTS, mse))
                      + f"  fastest rate x{rate / base:.2f}, slowest time constant {slowest:.2g} symbols")
    return 0


if __name__ == "__main__":
    sys.exit(main())
