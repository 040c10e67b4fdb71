#!/usr/bin/env python3
"""Four-pair stimulus for the bench of the equalizer start, and the check of its loads.

`gen` trains the floating-point equalizer of the bench through TIMING with the
register defaults and writes the FFE input and the training decision of every
pair for each advance after it. `check` reads the windows and loads that the
bench logged, identifies each window bit for bit as abt_rxeq_ident does, and
scores each load on the 8,192 symbols after its window against the model's
floating-point solve of the same taps, as the solver bench does.
"""

import argparse
import pathlib
import sys

import numpy as np

import gen_ident_vectors as ident
import gen_rxeq_vectors as ref
import gen_solve_vectors as solve

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import abt_rxeq  # noqa: E402

PASSES = 2
ADVANCES = {"5g": 200_000, "2g5": 110_000}


def train(plant, seed, count):
    """FFE input (eq_i units), line, past decisions and decisions of every pair after TIMING."""
    total = ident.TIMING_SYMBOLS + count + ident.SCORE
    x, _, _ = ref.plant_input(plant, np.random.default_rng(seed), total)
    eq = ref.Equalizer(ref.NUM_PAIRS, 11, 11)
    line = np.zeros((ref.NUM_PAIRS, total, ref.FFE_TAPS), dtype=np.float32)
    past = np.zeros((ref.NUM_PAIRS, total, ref.DFE_TAPS), dtype=np.float32)
    dec = np.zeros((ref.NUM_PAIRS, total), dtype=np.float32)
    for n in range(total):
        if n == 320 * 64:
            eq.mu_ffe = eq.mu_dfe = 12
        before = eq.a_hist.copy()
        code, _ = eq.step(x[:, n], False)
        if n >= ident.TIMING_SYMBOLS:
            line[:, n] = eq.x_hist * ref.FFE_GAIN
            past[:, n] = before
        dec[:, n] = np.where(code > 7, ref.TRAIN_LEVEL, -ref.TRAIN_LEVEL)
    start = ident.TIMING_SYMBOLS
    return x[:, start:], line[:, start:], past[:, start:], dec[:, start:]


def generate(args, x, dec):
    with open(args.out / "start_in.hex", "w") as f:
        for n in range(ADVANCES[args.rate]):
            word = 0
            for p in range(ref.NUM_PAIRS):
                raw = int(np.round(x[p, n] * 2**ref.EQ_FRAC))
                word |= (raw & 0xFFFF) << (16 * p)
                word |= int(dec[p, n] < 0) << (64 + p)
            f.write(f"{word:017x}\n")
    return 0


def check(args, x, line, past, dec):
    lines = (args.out / "start_log.txt").read_text().split("\n")
    windows = [list(map(int, l.split()[1:])) for l in lines if l.startswith("window")]
    loads = [l.split() for l in lines if l.startswith("load")]
    failures = 0
    expected_pairs = [w % ref.NUM_PAIRS for w in range(PASSES * ref.NUM_PAIRS)]
    if [p for p, _ in windows] != expected_pairs or len(loads) != len(expected_pairs):
        print(f"windows {windows} and {len(loads)} loads, expected pairs {expected_pairs} in order")
        return 1
    lags = abt_rxeq.identify_lags(abt_rxeq.Start())
    level = ref.FFE_GAIN
    for k, ((pair, first), load) in enumerate(zip(windows, loads)):
        load_pair = int(load[1])
        words = [int(w, 16) for w in load[3:]]
        ffe, dfe = solve.taps_from_words(words)
        begin = first - ident.PRIME
        x_raw = np.round(x[pair, begin:] * 2**ref.EQ_FRAC).astype(np.int64)
        negative = (dec[pair, begin:] < 0).astype(np.int64)
        taps, noise = ident.mirror(x_raw, negative)
        g = taps / 2**ident.TAP_FRAC * level
        noise = noise / 2 ** (2 * ref.EQ_FRAC) / (ident.WINDOW // 2) * level**2
        ffe_ref, dfe_ref = abt_rxeq.solve_start(g, noise, lags, solve.ITERATIONS)
        ffe_ref = np.round(ffe_ref * 2**solve.FFE_FRAC) / 2**solve.FFE_FRAC
        dfe_ref = np.round(dfe_ref * 2**solve.DFE_FRAC) / 2**solve.DFE_FRAC
        test = slice(first + ident.WINDOW, first + ident.WINDOW + ident.SCORE)
        score = dict(line=line[pair, test], past=past[pair, test], dec=dec[pair, test])
        hw_db = solve.mse_db(score, ffe, dfe)
        ref_db = solve.mse_db(score, ffe_ref, dfe_ref)
        ok = load_pair == pair and np.isfinite(hw_db) and hw_db <= ref_db + solve.TOLERANCE_DB
        failures += not ok
        print(f"window {k}: pair {pair} from advance {first}, loaded into pair {load_pair} at "
              f"advance {load[2]}: {hw_db:.2f} dB against {ref_db:.2f} dB{'' if ok else ', FAILED'}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=["gen", "check"])
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate", choices=["5g", "2g5"], default="5g")
    parser.add_argument("--channel", default="ref100m")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    x, line, past, dec = train(ref.Plant(args.channel, args.rate), args.seed, ADVANCES[args.rate])
    if args.step == "gen":
        return generate(args, x, dec)
    return check(args, x, line, past, dec)


if __name__ == "__main__":
    sys.exit(main())
