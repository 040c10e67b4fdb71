#!/usr/bin/env python3
"""Least-squares start of the FFE and training DFE from a channel estimate.

The equalizer trains with the register defaults through TIMING. At the start
of EQ each pair gathers the cross-correlation G(l) of its FFE input with its
own PAM2 decisions and the input power, and the taps of the MMSE-DFE of that
channel are solved by conjugate gradients with the matrix-vector products
formed from G. The script scores the start on later symbols and, with
--float, follows the decision-directed equalizer to the end of EQ.
"""

import argparse
import sys

import numpy as np

import gen_rxeq_vectors as ref

BLOCK = 64
TIMING_BLOCKS = 384
EQ_BLOCKS = 4096
GEAR0_BLOCKS = 320
EXIT_DB = -14.1
SCORE_SYMBOLS = 8192

# Lags of G(l) = E[u(n) s(n-l)], with s the decision sign of the output at n.
# Negative lags reach the FFE taps ahead of the target, positive ones the
# post-cursors. The DFE cancels lags 1 to 24.
PRE_LAGS = ref.FFE_TAPS - 1
POST_LAGS = 256
ID_SHIFT = 10  # step of the channel identification


def lag_range(post=POST_LAGS):
    return np.arange(-PRE_LAGS, post + 1)


def gather(u, s, lags):
    """Plain cross-correlation G(l) and the input power over one window; u in levels, s the decision signs."""
    n = np.arange(max(lags.max(), 0), len(u) + min(lags.min(), 0))
    g = np.array([np.mean(u[n] * s[n - l]) for l in lags])
    return g, float(np.mean(u[n] ** 2))


def identify(u, s, lags, shift=ID_SHIFT, decimation=1, bits=None):
    """Channel identification on the decisions: G += 2^-shift e(n) s(n-l), e = u - G . s.

    The regressor is a vector of signs, so the update is a sign change and a
    shift, and every mode of the loop has the same rate. Returns G and the
    power of the model plus that of the residual over the second half of the
    window, so that the solver takes the residual as the noise. The input
    power itself is too noisy for that, because the noise is 45 dB below it.
    """
    g = np.zeros(len(lags))
    n0 = max(lags.max(), 0)
    n1 = len(u) + min(lags.min(), 0)
    step = 2.0**-shift
    half = (n0 + n1) // 2
    square, count = 0.0, 0
    for n in range(n0, n1, decimation):
        v = s[n - lags]
        e = u[n] - g @ v
        if n >= half:
            square += e * e
            count += 1
        g += step * e * v
        if bits is not None:
            g = np.round(g * 2.0**bits) / 2.0**bits
    return g, float(g @ g) + square / count


def channel_matrix(g, lags):
    """H[k, i] = G(i - k) for FFE tap k and target offset i (0 is the decided symbol)."""
    cols = np.arange(lags.min(), lags.max() + ref.FFE_TAPS)
    table = dict(zip(lags.tolist(), g))
    h = np.array([[table.get(int(i - k), 0.0) for i in cols] for k in range(ref.FFE_TAPS)])
    return h, cols


class Quantizer:
    """Block-floating vectors: each vector shares one exponent and keeps `bits` of mantissa."""

    def __init__(self, bits):
        self.bits = bits

    def __call__(self, v):
        if self.bits is None:
            return v
        peak = np.max(np.abs(v))
        if peak == 0:
            return v
        step = 2.0 ** (np.ceil(np.log2(peak)) - (self.bits - 1))
        return np.clip(np.round(v / step), -(2 ** (self.bits - 1)), 2 ** (self.bits - 1) - 1) * step


def solve(g, power, lags, iterations=32, bits=None, reciprocal_bits=None):
    """FFE and DFE taps of the MMSE-DFE for the channel G, by conjugate gradients.

    The matrix A = H_f H_f^T + noise I is never formed. Every product is
    H_f (H_f^T p) + noise p, with H_f the columns of H outside the DFE span.
    Returns FFE taps (level units of y per level of u) and DFE taps (symbol units).
    """
    q = Quantizer(bits)
    g = q(g)
    h, cols = channel_matrix(g, lags)
    keep = ~((cols >= 1) & (cols <= ref.DFE_TAPS))
    hf = h[:, keep]
    noise = max(power - float(g @ g), 1e-6 * power)
    target = ref.TRAIN_LEVEL * h[:, cols == 0][:, 0]

    def divide(num, den):
        if reciprocal_bits is None:
            return num / den
        return num * Quantizer(reciprocal_bits)(np.array([1.0 / den]))[0]

    def product(p):
        return q(hf @ q(hf.T @ p) + noise * p)

    x = np.zeros(ref.FFE_TAPS)
    r = q(target.copy())
    p = r.copy()
    rr = float(r @ r)
    for _ in range(iterations):
        ap = product(p)
        alpha = divide(rr, float(p @ ap))
        x = q(x + alpha * p)
        r = q(r - alpha * ap)
        rr_new = float(r @ r)
        if rr_new == 0:
            break
        p = q(r + divide(rr_new, rr) * p)
        rr = rr_new
    combined = x @ h
    dfe = combined[keep == False] / ref.TRAIN_LEVEL  # noqa: E712
    return x, dfe


def optimum_taps(u_line, past, target):
    """Least-squares taps of the sample covariance, for reference."""
    reg = np.concatenate([u_line, -past], axis=1)
    w = np.linalg.solve(reg.T @ reg, reg.T @ target)
    return w[: ref.FFE_TAPS], w[ref.FFE_TAPS :]


def mse_db(u_line, past, target, ffe, dfe):
    e = u_line @ ffe - past @ dfe - target
    return 10 * np.log10(np.mean(e**2))


def train(plant, seed, symbols):
    """Defaults through TIMING, then `symbols` more with the line, past decisions and decisions kept."""
    timing = TIMING_BLOCKS * BLOCK
    x, codes, _ = ref.plant_input(plant, np.random.default_rng(seed), timing + symbols)
    eq = ref.Equalizer(ref.NUM_PAIRS, 11, 11)
    line = np.zeros((ref.NUM_PAIRS, symbols, ref.FFE_TAPS))
    past = np.zeros((ref.NUM_PAIRS, symbols, ref.DFE_TAPS))
    dec = np.zeros((ref.NUM_PAIRS, symbols))
    for n in range(timing + symbols):
        if n == GEAR0_BLOCKS * BLOCK:
            eq.mu_ffe = eq.mu_dfe = 12
        before = eq.a_hist.copy()
        code, _ = eq.step(x[:, n], False)
        if n >= timing:
            i = n - timing
            line[:, i] = eq.x_hist * ref.FFE_GAIN
            past[:, i] = before
            dec[:, i] = np.where(code > 7, ref.TRAIN_LEVEL, -ref.TRAIN_LEVEL)
    return x, codes, line, past, dec, eq


def estimate(args, u, s, lags):
    if args.method == "corr":
        return gather(u, s, lags)
    return identify(u, s, lags, args.shift, args.decimation, args.gbits)


def solver_kwargs(args):
    if args.bits[0] == 0:
        return dict(iterations=args.iterations[0])
    return dict(iterations=args.iterations[0], bits=args.bits[0], reciprocal_bits=args.bits[0])


def score(args):
    """MSE of starts solved from windows of the decisions after TIMING, on later symbols."""
    for channel in args.channel:
        for rate in args.rate:
            plant = ref.Plant(channel, rate)
            windows = sorted(args.window)
            kept = args.delay + max(windows) + SCORE_SYMBOLS
            _, _, line, past, dec, eq = train(plant, args.seed, kept)
            test = slice(kept - SCORE_SYMBOLS, kept)
            print(f"{channel} {rate}, seed {args.seed}, {args.method}, shift {args.shift}, window from EQ symbol {args.delay}")
            rows = {}
            for p in range(ref.NUM_PAIRS):
                u = line[p, :, 0]
                s = dec[p] / ref.TRAIN_LEVEL
                ffe_opt, dfe_opt = optimum_taps(line[p, test], past[p, test], dec[p, test])
                rows.setdefault("optimum on the scored symbols", []).append(
                    mse_db(line[p, test], past[p, test], dec[p, test], ffe_opt, dfe_opt))
                for window in windows:
                    for post in args.post:
                        lags = lag_range(post)
                        part = slice(args.delay, args.delay + window)
                        g, power = estimate(args, u[part], s[part], lags)
                        for label, kwargs in solver_variants(args):
                            ffe, dfe = solve(g, power, lags, **kwargs)
                            key = f"{window:6} symbols, lags to {post:3}, {label}"
                            rows.setdefault(key, []).append(mse_db(line[p, test], past[p, test], dec[p, test], ffe, dfe))
            for key, values in rows.items():
                print(f"  {key:58} " + " ".join(f"{v:6.1f} dB" for v in values), flush=True)


def solver_variants(args):
    out = []
    for iterations in args.iterations:
        for bits in args.bits:
            if bits == 0:
                out.append((f"float, {iterations} iterations", dict(iterations=iterations)))
            else:
                out.append((f"{bits} bits, {iterations} iterations",
                            dict(iterations=iterations, bits=bits, reciprocal_bits=bits)))
    return out


def follow(args):
    """Decision-directed equalizer through TIMING and EQ, with the start solved after each window."""
    for channel in args.channel:
        for rate in args.rate:
            plant = ref.Plant(channel, rate)
            timing = TIMING_BLOCKS * BLOCK
            total = timing + EQ_BLOCKS * BLOCK
            x, _, _ = ref.plant_input(plant, np.random.default_rng(args.seed), total)
            eq = ref.Equalizer(ref.NUM_PAIRS, 11, 11)
            window = args.window[0]
            lags = lag_range(args.post[0])
            kwargs = solver_kwargs(args)
            u_keep = np.zeros((ref.NUM_PAIRS, window))
            s_keep = np.zeros((ref.NUM_PAIRS, window))
            sq = np.zeros((ref.NUM_PAIRS, total))
            first = timing + args.delay
            loads = [first + (k + 1) * window - 1 for k in range(0 if args.no_start else args.passes)]
            for n in range(total):
                if n in (GEAR0_BLOCKS * BLOCK, timing + GEAR0_BLOCKS * BLOCK) and not (args.hold and loads and n > loads[-1]):
                    eq.mu_ffe = eq.mu_dfe = 12
                if n == timing:
                    eq.mu_ffe = eq.mu_dfe = 11
                code, err = eq.step(x[:, n], False)
                sq[:, n] = np.minimum(err * err, 1.0)
                i = (n - first) % window
                if first <= n <= loads[-1] if loads else False:
                    u_keep[:, i] = eq.x_hist[:, 0] * ref.FFE_GAIN
                    s_keep[:, i] = np.where(code > 7, 1.0, -1.0)
                if n in loads:
                    for p in range(ref.NUM_PAIRS):
                        g, power = estimate(args, u_keep[p], s_keep[p], lags)
                        ffe, dfe = solve(g, power, lags, **kwargs)
                        eq.c[p] = np.clip(ffe, -2.0, 2.0 - 2.0**-14)
                        eq.b[p] = np.clip(dfe, -8.0, 8.0 - 2.0**-10)
                    eq.pending = []
                    if args.hold and n == loads[-1]:
                        # the loops stop, or run at a smaller step, after the last start
                        eq.mu_ffe = eq.mu_dfe = args.after_shift
            report(args, channel, rate, sq, timing, loads, window, kwargs)


def report(args, channel, rate, sq, timing, loads, window, kwargs):
    to_db = lambda v: 10 * np.log10(v)
    total = sq.shape[1]
    short = np.zeros_like(sq)
    acc = np.zeros(ref.NUM_PAIRS)
    for i in range(total):
        acc += (sq[:, i] - acc) * 2.0**-ref.MSE_SHIFT
        short[:, i] = acc
    ends = np.arange(timing + BLOCK - 1, total, BLOCK)
    below = np.all(to_db(short[:, ends]) < EXIT_DB, axis=0)
    if args.no_start:
        label = "no start"
    else:
        label = (f"{args.passes} passes of {window} symbols from EQ symbol {args.delay}, lags to {args.post[0]}, "
                 f"{args.method} shift {args.shift} decimation {args.decimation} G bits {args.gbits}, {kwargs}")
    print(f"{channel} {rate} seed {args.seed}, {label}")
    for k, load in enumerate(loads):
        after = load + 1 + 2048
        print(f"  2,048 symbols after load {k + 1}: " + " ".join(f"{to_db(np.mean(sq[p, after - 2048 : after])):6.1f} dB" for p in range(4)))
    print("  last 2,048 symbols of EQ:    " + " ".join(f"{to_db(np.mean(sq[p, -2048:])):6.1f} dB" for p in range(4)))
    if below.any():
        block = int(np.argmax(below))
        end = ends[block]
        print(f"  first exit at EQ block {block + 1}, short-term MSE there: "
              + " ".join(f"{to_db(short[p, end]):6.1f} dB" for p in range(4))
              + "; 2,048 symbols before it: "
              + " ".join(f"{to_db(np.mean(sq[p, end - 2047 : end + 1])):6.1f} dB" for p in range(4)), flush=True)
    else:
        print("  no EQ block end with every pair below the threshold", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channel", choices=["ref100m", "short10m"], action="append")
    parser.add_argument("--rate", choices=["5g", "2g5"], action="append")
    parser.add_argument("--window", type=int, action="append", help="symbols of the estimate")
    parser.add_argument("--post", type=int, action="append", help="last post-cursor lag of the estimate")
    parser.add_argument("--bits", type=int, action="append", help="mantissa bits of the solver (0: float)")
    parser.add_argument("--iterations", type=int, action="append")
    parser.add_argument("--float", dest="follow", action="store_true", help="follow the equalizer to the end of EQ")
    parser.add_argument("--delay", type=int, default=0, help="symbols of EQ before the window opens")
    parser.add_argument("--no-start", action="store_true")
    parser.add_argument("--hold", action="store_true", help="change both LMS steps after the last start")
    parser.add_argument("--after-shift", type=int, default=60, help="step shift with --hold (60 stops the loops)")
    parser.add_argument("--passes", type=int, default=2, help="starts solved one after another")
    parser.add_argument("--method", choices=["id", "corr"], default="id")
    parser.add_argument("--shift", type=int, default=ID_SHIFT)
    parser.add_argument("--decimation", type=int, default=1)
    parser.add_argument("--gbits", type=int, help="fraction bits of the identified channel")
    args = parser.parse_args()
    args.channel = args.channel or ["ref100m"]
    args.rate = args.rate or ["5g", "2g5"]
    args.window = args.window or [16384]
    args.post = args.post or [POST_LAGS]
    args.bits = args.bits or [18]
    args.iterations = args.iterations or [32]
    if args.follow:
        follow(args)
    else:
        score(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
