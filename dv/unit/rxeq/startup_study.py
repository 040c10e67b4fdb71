#!/usr/bin/env python3
"""Start-up of the receive equalizer on the committed channels, against step size, input scale and method."""

import argparse
import sys

import numpy as np

import gen_rxeq_vectors as ref

# Each variant: FFE gain, FFE and DFE step shifts, DFE adapting in TIMING, CMA error in TIMING
VARIANTS = {
    "chosen": (4.0, 11, 11, True, False),
    "ffe_first": (4.0, 11, 12, False, False),
    "cma_first": (4.0, 11, 12, False, True),
    "unity_gain": (1.0, 13, 11, True, False),
    "large_steps": (4.0, 9, 10, True, False),
}
CLEAN_WINDOW = 2000  # symbols without a wrong decision that count as converged
MSE_GOAL_DB = -10.0


def run_variant(plant, seeds, count, variant, target):
    gain, mu_ffe, mu_dfe, dfe_timing, cma = VARIANTS[variant]
    plant.target = target
    xs, codes = [], []
    for seed in seeds:
        x, c, _ = ref.plant_input(plant, np.random.default_rng(seed), count)
        xs.append(x * ref.FFE_GAIN / gain)
        codes.append(c)
    x = ref.quantize_input(np.concatenate(xs))
    codes = np.concatenate(codes)
    rows = x.shape[0]
    pinned = tuple(range(0, rows, ref.NUM_PAIRS))
    eq = ref.Equalizer(rows, mu_ffe, mu_dfe, pinned, gain)
    dec = np.zeros((rows, count), dtype=int)
    err = np.zeros((rows, count))
    for n in range(count):
        timing = n < ref.TIMING_SYMBOLS
        dec[:, n], err[:, n] = eq.step(x[:, n], False, dfe_timing or not timing, cma and timing)

    results = []
    for r in range(rows):
        p = r % ref.NUM_PAIRS
        best = None
        for delay in range(ref.FFE_MAIN + plant.cursor[p] - 2, ref.FFE_MAIN + plant.cursor[p] + 3):
            ok = dec[r, delay:] == codes[r, : count - delay]
            if best is None or ok[-CLEAN_WINDOW:].sum() > best[-CLEAN_WINDOW:].sum():
                best = ok
        wrong = np.nonzero(~best)[0]
        clean = len(wrong) == 0 or wrong[-1] < len(best) - CLEAN_WINDOW
        inverted = any(
            np.all(dec[r, -CLEAN_WINDOW:] != codes[r, count - CLEAN_WINDOW - d : count - d])
            for d in range(ref.FFE_MAIN, ref.FFE_MAIN + 12)
        )
        last = int(wrong[-1]) + 1 if len(wrong) else 0
        mse = np.convolve(err[r] ** 2, np.ones(1024) / 1024, mode="valid")
        reached = np.nonzero(10 * np.log10(mse) < MSE_GOAL_DB)[0]
        results.append(
            dict(clean=clean, inverted=inverted, last=last, mse_db=10 * np.log10(np.mean(err[r, -CLEAN_WINDOW:] ** 2)),
                 goal=int(reached[0]) + 1024 if len(reached) else -1, pinned=r in pinned)
        )
    return results


def ted_bias(plant, seed, count=200000):
    """Mueller-Muller bias of the data-mode decisions saturated at +-31, on pair A's precoded signal.

    The channel after an ideal FFE is 1 + B with B the post-cursors of the main
    cursor, so the unwrapped value u = (1 + B) v is exactly the decision. The
    bias is the detector mean at the ideal phase over its gain, in cursor units.
    """
    h = plant.il[0][plant.cursor[0] :]
    b = h[1 : ref.DFE_TAPS + 1] / h[0]
    rng = np.random.default_rng(seed)
    v = ref.thp(2.0 * rng.integers(0, 16, count) - 15.0, b, [0.0] * ref.DFE_TAPS)
    u = np.convolve(v, np.concatenate([[1.0], b]))[:count]
    out = {}
    for name, clip in (("full", np.inf), ("saturated", 31.0)):
        d = np.clip(u, -clip, clip)
        detector = np.mean(u[1:] * d[:-1] - u[:-1] * d[1:])
        out[name] = detector / np.mean(u * d)
    return out, float(np.mean(np.abs(u) > 31))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=8)
    parser.add_argument("--variants", default="chosen,ffe_first,cma_first,unity_gain,large_steps")
    args = parser.parse_args()
    seeds = range(1, args.seeds + 1)
    print(f"{'channel':10} {'rate':4} {'variant':12} {'clean':>7} {'inverted':>8} {'last wrong':>10} "
          f"{'MSE<-10dB':>10} {'pair A MSE':>10} {'others MSE':>10}")
    for name in ("ref100m", "short10m"):
        for rate in ("5g", "2g5"):
            plant = ref.Plant(name, rate)
            target = ref.AGC_TARGET[(name, rate)]
            count = ref.PLANT_TRAIN[rate]
            for variant in args.variants.split(","):
                res = run_variant(plant, seeds, count, variant, target)
                clean = sum(r["clean"] for r in res)
                inverted = sum(r["inverted"] for r in res)
                last = max(r["last"] for r in res if r["clean"]) if clean else -1
                goal = [r["goal"] for r in res]
                goal_txt = f"{max(goal)}" if min(goal) >= 0 else f"{sum(g >= 0 for g in goal)}/{len(goal)}"
                pin = np.mean([r["mse_db"] for r in res if r["pinned"]])
                free = np.mean([r["mse_db"] for r in res if not r["pinned"]])
                print(f"{name:10} {rate:4} {variant:12} {clean:3}/{len(res):<3} {inverted:8} {last:10} {goal_txt:>10} "
                      f"{pin:10.1f} {free:10.1f}")
                sys.stdout.flush()
    for rate in ("5g", "2g5"):
        bias, beyond = ted_bias(ref.Plant("ref100m", rate), 1)
        print(f"ref100m {rate}: |u| > 31 in {100 * beyond:.1f} % of symbols, detector offset "
              f"{bias['full']:+.4f} unsaturated, {bias['saturated']:+.4f} saturated at 31 (cursor units)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
