#!/usr/bin/env python3
"""Identified taps for the solver bench of the equalizer start, and the check of its result.

`gen` trains the floating-point equalizer of the bench through TIMING, identifies
one pair bit for bit as abt_rxeq_ident does and writes the taps and the noise, and the
cycles of a solve and of its reads in the model's schedule.
`check` reads the FFE and DFE taps that the solver wrote and scores them on the
next 8,192 symbols against the model's floating-point solve of the same taps,
with the main tap held at 1.0 where --pin is given. With --swapped the pair's input is
negated, as a cable that swaps its wires does, the decisions still follow the partner and
the pin is -1.0.
"""

import argparse
import pathlib
import sys

import numpy as np

import gen_ident_vectors as ident
import gen_rxeq_vectors as ref

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import abt_rxeq  # noqa: E402

ITERATIONS = 48
FFE_FRAC = 14
FFE_W = 16
DFE_FRAC = 10
DFE_W = 14
# With 18-bit vectors and 48 iterations the model's block-floating solver came within
# 0.1 dB of floating point on every pair (receive equalizer note, Least-squares start).
# The solver may lose 0.3 dB, as the identification may against its floating-point model.
TOLERANCE_DB = 0.3


def taps_from_words(words):
    """FFE and DFE taps from the solver's output words, FFE first."""
    ffe = np.array([ref.signed(w & ((1 << FFE_W) - 1), FFE_W) for w in words[: ref.FFE_TAPS]])
    dfe = np.array([ref.signed(w & ((1 << DFE_W) - 1), DFE_W) for w in words[ref.FFE_TAPS :]])
    return ffe / 2**FFE_FRAC, dfe / 2**DFE_FRAC


def generate(args):
    plant = ref.Plant(args.channel, args.rate)
    x, line, past, dec = ident.train(plant, args.seed)
    p = args.pair
    sign = -1 if args.swapped else 1
    x_raw = sign * np.round(x[p] * 2**ref.EQ_FRAC).astype(np.int64)
    negative = (dec[p] < 0).astype(np.int64)
    taps, noise = ident.mirror(x_raw, negative)
    with open(args.out / "solve_in.hex", "w") as f:
        for t in taps:
            f.write(f"{int(t) & (2**ident.TAP_W - 1):05x}\n")
        f.write(f"{noise:09x}\n")
    # The model's schedule gives each solve these cycles and frees the identification after
    # the solver's reads.
    start = abt_rxeq.Start()
    solve_cycles = start.solve_cycles + (start.pin_cycles if args.pin else 0)
    (args.out / "solve_cycles.txt").write_text(f"{solve_cycles} {start.read_cycles}\n")
    test = slice(ident.PRIME + ident.WINDOW, ident.PRIME + ident.WINDOW + ident.SCORE)
    np.savez(args.out / "solve_score.npz", taps=taps, noise=noise,
             line=sign * line[p, test], past=past[p, test], dec=dec[p, test])
    return 0


def mse_db(score, ffe, dfe):
    e = score["line"] @ ffe - score["past"] @ dfe - score["dec"]
    return 10 * np.log10(np.mean(e**2))


def check(args):
    score = np.load(args.out / "solve_score.npz")
    words = [int(w, 16) for w in (args.out / "solve_out.hex").read_text().split()]
    ffe, dfe = taps_from_words(words)
    if len(dfe) != ref.DFE_TAPS:
        print(f"expected {ref.FFE_TAPS + ref.DFE_TAPS} taps, read {len(words)}")
        return 1

    lags = abt_rxeq.identify_lags(abt_rxeq.Start())
    level = ref.FFE_GAIN
    g = score["taps"] / 2**ident.TAP_FRAC * level
    noise = float(score["noise"]) / 2 ** (2 * ref.EQ_FRAC) / (ident.WINDOW // 2) * level**2
    pin = abt_rxeq.pinned_main(abt_rxeq.POLARITY_INVERTED if args.swapped else abt_rxeq.POLARITY_NORMAL) if args.pin else None
    ffe_exact, dfe_exact = abt_rxeq.solve_start(g, noise, lags, ITERATIONS, pin)
    # The reference is held in the formats of the tap registers, as the solver's taps are.
    ffe_float = np.clip(np.round(ffe_exact * 2**FFE_FRAC), -(2 ** (FFE_W - 1)), 2 ** (FFE_W - 1) - 1) / 2**FFE_FRAC
    dfe_float = np.clip(np.round(dfe_exact * 2**DFE_FRAC), -(2 ** (DFE_W - 1)), 2 ** (DFE_W - 1) - 1) / 2**DFE_FRAC

    hw_db = mse_db(score, ffe, dfe)
    float_db = mse_db(score, ffe_float, dfe_float)
    print(f"solver taps {hw_db:.2f} dB, floating-point solve {float_db:.2f} dB in the tap formats, "
          f"{mse_db(score, ffe_exact, dfe_exact):.2f} dB unrounded, "
          f"largest FFE difference {np.max(np.abs(ffe - ffe_float)):.4f}, "
          f"largest DFE difference {np.max(np.abs(dfe - dfe_float)):.4f}")
    if not np.isfinite(hw_db) or hw_db > float_db + TOLERANCE_DB:
        print(f"the solver loses more than {TOLERANCE_DB} dB")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=["gen", "check"])
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate", choices=["5g", "2g5"], default="5g")
    parser.add_argument("--channel", default="ref100m")
    parser.add_argument("--pair", type=int, default=1)
    parser.add_argument("--pin", action="store_true", help="main tap held at 1.0")
    parser.add_argument("--swapped", action="store_true", help="input negated, pin at -1.0")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    return generate(args) if args.step == "gen" else check(args)


if __name__ == "__main__":
    sys.exit(main())
