#!/usr/bin/env python3
"""Stimulus and expected taps for the channel identification bench of the equalizer start."""

import argparse
import pathlib
import sys

import numpy as np

import gen_rxeq_vectors as ref

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import abt_rxeq  # noqa: E402

# FORMATS OF THE IDENTIFICATION
LAGS = 288
PRE = 31
DELAY = 3
TAP_W = 20
TAP_FRAC = 16
SUM_SHIFT = 5  # tap bits below the input format
STEP_SHIFT = 9 - (TAP_FRAC - ref.EQ_FRAC)
WINDOW = 8192
NOISE_W = 35
MAG_MAX = 2047
EQ_MAX = 32767

PRIME = 320  # advances before the clear
TIMING_SYMBOLS = 384 * 64
SCORE = 8192
# A start solved from the fixed-point taps may lose this much against the
# floating-point identification of the model on the same decisions.
TOLERANCE_DB = 0.3


def train(plant, seed):
    """FFE input, line, past decisions and decisions of every pair after TIMING with the register defaults."""
    count = TIMING_SYMBOLS + PRIME + WINDOW + SCORE
    x, _, _ = ref.plant_input(plant, np.random.default_rng(seed), count)
    eq = ref.Equalizer(ref.NUM_PAIRS, 11, 11)
    line = np.zeros((ref.NUM_PAIRS, count, ref.FFE_TAPS))
    past = np.zeros((ref.NUM_PAIRS, count, ref.DFE_TAPS))
    dec = np.zeros((ref.NUM_PAIRS, count))
    for n in range(count):
        if n == 320 * 64:
            eq.mu_ffe = eq.mu_dfe = 12
        before = eq.a_hist.copy()
        code, _ = eq.step(x[:, n], False)
        line[:, n] = eq.x_hist * ref.FFE_GAIN
        past[:, n] = before
        dec[:, n] = np.where(code > 7, ref.TRAIN_LEVEL, -ref.TRAIN_LEVEL)
    start = TIMING_SYMBOLS
    return x[:, start:], line[:, start:], past[:, start:], dec[:, start:]


def mirror(x_raw, negative):
    """Bit-true identification: advances PRIME.. after the clear. Returns taps and noise."""
    hist_w = LAGS + DELAY
    sign_q = np.zeros(hist_w - 1, dtype=np.int64)
    line_q = np.zeros(PRE, dtype=np.int64)
    for n in range(PRIME):
        sign_q = np.concatenate([[negative[n]], sign_q[:-1]])
        line_q = np.concatenate([[x_raw[n]], line_q[:-1]])
    taps = np.zeros(LAGS, dtype=np.int64)
    sum1 = np.zeros(LAGS // 8, dtype=np.int64)
    sum2 = np.zeros(LAGS // 48, dtype=np.int64)
    x1 = x2 = err = 0
    noise = 0
    for k in range(WINDOW):
        n = PRIME + k
        hist = np.concatenate([[negative[n]], sign_q])
        signs = 1 - 2 * hist
        new_sum1 = (signs[:LAGS] * (taps >> SUM_SHIFT)).reshape(-1, 8).sum(axis=1)
        new_sum2 = sum1.reshape(-1, 6).sum(axis=1)
        new_err = int(np.clip(x2 - sum2.sum(), -EQ_MAX - 1, EQ_MAX))
        step = err >> STEP_SHIFT
        taps = taps + signs[DELAY : DELAY + LAGS] * step
        assert np.all(np.abs(taps) < 2 ** (TAP_W - 1)), "tap beyond s3.16"
        if k >= WINDOW // 2:
            mag = int(np.clip(err, -MAG_MAX, MAG_MAX))
            noise += mag * mag
        sum1, sum2, x2, x1, err = new_sum1, new_sum2, x1, int(line_q[PRE - 1]), new_err
        sign_q = hist[:-1]
        line_q = np.concatenate([[x_raw[n]], line_q[:-1]])
    return taps, noise


def score(line, past, dec, g, noise, lags):
    ffe, dfe = abt_rxeq.solve_start(g, noise, lags, 32)
    e = line @ ffe - past @ dfe - dec
    return 10 * np.log10(np.mean(e**2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate", choices=["5g", "2g5"], default="5g")
    parser.add_argument("--channel", default="ref100m")
    parser.add_argument("--pair", type=int, default=1)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    plant = ref.Plant(args.channel, args.rate)
    x, line, past, dec = train(plant, args.seed)
    p = args.pair
    x_raw = np.round(x[p] * 2**ref.EQ_FRAC).astype(np.int64)
    negative = (dec[p] < 0).astype(np.int64)
    taps, noise = mirror(x_raw, negative)

    with open(args.out / "ident_in.hex", "w") as f:
        for n in range(PRIME + WINDOW):
            f.write(f"{(int(negative[n]) << 16) | (int(x_raw[n]) & 0xFFFF):05x}\n")
    with open(args.out / "ident_ref.hex", "w") as f:
        for t in taps:
            f.write(f"{int(t) & (2**TAP_W - 1):05x}\n")
        f.write(f"{noise:09x}\n")

    # The start from these taps against the model's floating-point identification on the
    # same decisions, fed to all four pairs of the model's start unit.
    lags = abt_rxeq.identify_lags(abt_rxeq.Start())
    unit = abt_rxeq.StartUnit(abt_rxeq.Start(serial=False, passes=1))
    u = line[p, :, 0]
    s = np.sign(dec[p])
    first = PRIME
    unit.line[:] = u[first - 1 :: -1][: unit.line.shape[1]]
    unit.signs[:] = s[first - 1 :: -1][: unit.signs.shape[1]]
    loads = []
    for n in range(first, first + WINDOW):
        loads += unit.push(np.full(ref.NUM_PAIRS, u[n]), np.full(ref.NUM_PAIRS, s[n]))
    _, ffe_float, dfe_float = loads[0]
    level = ref.FFE_GAIN  # taps and residual are in the units of eq_i, a quarter of the level
    g_fixed = taps / 2**TAP_FRAC * level
    noise_fixed = noise / 2 ** (2 * ref.EQ_FRAC) / (WINDOW // 2) * level**2
    test = slice(PRIME + WINDOW, PRIME + WINDOW + SCORE)
    fixed_db = score(line[p, test], past[p, test], dec[p, test], g_fixed, noise_fixed, lags)
    e = line[p, test] @ ffe_float - past[p, test] @ dfe_float - dec[p, test]
    float_db = 10 * np.log10(np.mean(e**2))
    print(f"pair {p}: start from the fixed-point taps {fixed_db:.2f} dB, "
          f"from the floating-point identification {float_db:.2f} dB")
    if fixed_db > float_db + TOLERANCE_DB:
        print("fixed-point identification loses more than the tolerance")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
