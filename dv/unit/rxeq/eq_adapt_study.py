#!/usr/bin/env python3
"""FFE and DFE adaptation schemes on the 100 m reference channel, against the EQ state of the register defaults.

The linear part takes the least-squares FFE and DFE for ideal past decisions
and follows the mean tap error of the decimated LMS through TIMING and EQ, so
it bounds what a scheme can reach without gradient noise and with every
decision right. The decision-directed part (--float) runs the floating-point
equalizer of the bench on the same timeline.
"""

import argparse
import sys

import numpy as np
from scipy.linalg import expm
from scipy.signal import lfilter

import gen_rxeq_vectors as ref

REGRESSION_SYMBOLS = 50000
BLOCK = 64
TIMING_BLOCKS = 384  # agc_blocks and the GEAR_TKP schedule of a master
EQ_BLOCKS = 4096  # EQ limit of the register defaults
GEAR0_BLOCKS = 320  # DUR0 of GEAR_FFE and GEAR_DFE
EXIT_DB = -14.1  # MSE_THRESH.EQ
# Largest mode rate per symbol taken as stable for the delayed, decimated
# update. At 5G 2^-11 for both loops gives 0.036, and a second gear of 2^-10
# and 2^-7 (0.079) diverges in the decision-directed run.
RATE_LIMIT = 0.06

# Each scheme: FFE and DFE shifts of the first and second gear, the start, and
# the dynamics ("joint" LMS, "schur" for an FFE that sees the DFE at its
# conditional optimum, "highpass" for a gradient weighted by 1 + 4 (1 - cos w)).
SCHEMES = {
    "register defaults": dict(gears=((11, 11), (12, 12))),
    "steps held at 2^-11": dict(gears=((11, 11), (11, 11))),
    "DFE 2^-8": dict(gears=((11, 8), (11, 8))),
    "FFE 2^-10, DFE 2^-8": dict(gears=((10, 8), (10, 8))),
    "best decision delay": dict(gears=((11, 11), (11, 11)), delay="best"),
    "high-frequency weighted gradient": dict(gears=((11, 11), (11, 11)), dynamics="highpass"),
    "DFE preset to its optimum": dict(gears=((11, 11), (11, 11)), start="dfe"),
    "FFE preset to its optimum": dict(gears=((11, 11), (11, 11)), start="ffe"),
    "decoupled, FFE 2^-10": dict(gears=((10, 11), (10, 11)), dynamics="schur"),
    "decoupled, FFE 2^-9": dict(gears=((9, 11), (9, 11)), dynamics="schur"),
}


def regression(plant, seed):
    """Regressors of every pair: FFE line (level units) and training decisions."""
    x, codes, _ = ref.plant_input(plant, np.random.default_rng(seed), REGRESSION_SYMBOLS + 400)
    a = np.where(codes > 7, ref.TRAIN_LEVEL, -ref.TRAIN_LEVEL)
    n = np.arange(200, 200 + REGRESSION_SYMBOLS)
    return x, a, n


def optimum(x, a, n, p, delay):
    ffe_in = np.stack([x[p, n - k] for k in range(ref.FFE_TAPS)], axis=1) * ref.FFE_GAIN
    dfe_in = np.stack([a[p, n - delay - k] for k in range(1, ref.DFE_TAPS + 1)], axis=1)
    u = np.concatenate([ffe_in, -dfe_in], axis=1)
    target = a[p, n - delay]
    r = u.T @ u / len(n)
    cross = u.T @ target / len(n)
    w = np.linalg.solve(r, cross)
    return r, w, float(np.mean(target**2) - cross @ w)


def schedule():
    """(symbols, gear index) of TIMING and EQ, each restarting the gear schedule."""
    timing = [(GEAR0_BLOCKS * BLOCK, 0), ((TIMING_BLOCKS - GEAR0_BLOCKS) * BLOCK, 1)]
    eq = [(GEAR0_BLOCKS * BLOCK, 0), ((EQ_BLOCKS - GEAR0_BLOCKS) * BLOCK, 1)]
    return timing + eq


def step_vector(mu_ffe, mu_dfe):
    # each tap is updated once in LMS_PHASES symbols; the DFE regressor is sign(a) = a / 9
    return np.r_[np.full(ref.FFE_TAPS, 2.0**-mu_ffe / ref.LMS_PHASES / ref.FFE_GAIN),
                 np.full(ref.DFE_TAPS, 2.0**-mu_dfe / ref.LMS_PHASES / ref.TRAIN_LEVEL)]


def bound(r, w, jmin, scheme):
    """MSE in dB at the end of EQ, and the largest mode rate per symbol."""
    nf = ref.FFE_TAPS
    dynamics = scheme.get("dynamics", "joint")
    start = np.zeros(len(w))
    start[ref.FFE_MAIN] = 1.0
    if scheme.get("start") == "dfe":
        start[nf:] = w[nf:]
    if scheme.get("start") == "ffe":
        start[:nf] = w[:nf]
    if dynamics == "schur":
        # DFE at its conditional optimum: the FFE sees the Schur complement
        r_eff = r[:nf, :nf] - r[:nf, nf:] @ np.linalg.solve(r[nf:, nf:], r[nf:, :nf])
        dev = start[:nf] - w[:nf]
    else:
        r_eff = r
        dev = start - w
    weight = np.eye(len(dev))
    if dynamics == "highpass":
        second = 2 * np.eye(nf) - np.eye(nf, k=1) - np.eye(nf, k=-1)
        weight[:nf, :nf] += 2 * second
    fastest = 0.0
    for symbols, gear in schedule():
        step = step_vector(*scheme["gears"][gear])[: len(dev)]
        m = (step[:, None] * weight) @ r_eff
        fastest = max(fastest, float(np.max(np.linalg.eigvals(m).real)))
        dev = expm(-m * symbols) @ dev
    return 10 * np.log10(jmin + dev @ r_eff @ dev), fastest


def linear(rates, seed):
    rows = []
    for rate in rates:
        plant = ref.Plant("ref100m", rate)
        x, a, n = regression(plant, seed)
        per_pair = []
        for p in range(ref.NUM_PAIRS):
            d0 = ref.FFE_MAIN + plant.cursor[p]
            fits = {dd: optimum(x, a, n, p, d0 + dd) for dd in (-1, 0, 1, 2)}
            per_pair.append(fits)
            print(f"{rate:3} pair {p}: optimum by decision delay "
                  + " ".join(f"{dd:+d}: {10 * np.log10(f[2]):6.1f} dB" for dd, f in fits.items()))
        opt = [10 * np.log10(per_pair[p][0][2]) for p in range(ref.NUM_PAIRS)]
        rows.append((rate, "least-squares optimum", opt, None))
        for name, scheme in SCHEMES.items():
            mse, fastest = [], 0.0
            for p in range(ref.NUM_PAIRS):
                if scheme.get("delay") == "best":
                    value = min(bound(*per_pair[p][dd], scheme)[0] for dd in per_pair[p])
                    rate_max = bound(*per_pair[p][0], scheme)[1]
                else:
                    value, rate_max = bound(*per_pair[p][0], scheme)
                mse.append(value)
                fastest = max(fastest, rate_max)
            rows.append((rate, name, mse, fastest))
    print()
    print(f"{'rate':4} {'scheme':34} " + " ".join(f"pair {p:1}   " for p in range(4)) + " fastest mode")
    for rate, name, mse, fastest in rows:
        flag = "" if fastest is None else f"{fastest:.3f}" + (" unstable" if fastest > RATE_LIMIT else "")
        worst = max(mse)
        margin = "" if fastest is None else ("  1 dB under the exit" if worst < EXIT_DB - 1.0 else "")
        print(f"{rate:4} {name:34} " + " ".join(f"{m:6.1f} dB" for m in mse) + f"  {flag}{margin}")


# DECISION-DIRECTED RUNS
class Decoupled(ref.Equalizer):
    """FFE regressor with the part explained by the past decisions removed.

    The projection uses a running correlation g(l) = E[x(n-k) sign(a(n-j))],
    l = j - k, learned from the decisions, so the FFE gradient no longer
    depends on the DFE error. Used from the start of EQ.
    """

    lags = np.arange(-(ref.FFE_TAPS - 1), ref.DFE_TAPS + 1)

    def __init__(self, pairs, mu_ffe, mu_dfe, corr_shift=10):
        super().__init__(pairs, mu_ffe, mu_dfe)
        self.corr = np.zeros((pairs, len(self.lags)))
        self.corr_shift = corr_shift
        self.decouple = False
        k = np.arange(ref.FFE_TAPS)[:, None]
        j = np.arange(1, ref.DFE_TAPS + 1)[None, :]
        self.index = (j - k) - self.lags[0]
        self.pair_k = np.clip(1 - self.lags, 0, ref.FFE_TAPS - 1)
        self.pair_j = self.lags + self.pair_k

    def step(self, x, modulo, dfe_on=True, cma=False):
        line = np.concatenate([x[:, None], self.x_hist[:, :-1]], axis=1)
        signs = np.sign(self.a_hist)
        valid = self.pair_j >= 1
        sample = line[:, self.pair_k[valid]] * signs[:, self.pair_j[valid] - 1]
        self.corr[:, valid] += (sample - self.corr[:, valid]) * 2.0**-self.corr_shift
        if not self.decouple:
            return super().step(x, modulo, dfe_on, cma)
        projection = np.einsum("pkj,pj->pk", self.corr[:, self.index], signs)
        # The base step forms the gradient from the plain line, so the
        # projection is added back as a second update with the same delay.
        code, err = super().step(x, modulo, dfe_on, cma)
        phase = (self.n - 1) % ref.LMS_PHASES
        lanes = ref.FFE_TAPS // ref.LMS_PHASES
        taps = slice(phase * lanes, (phase + 1) * lanes)
        e_clip = np.clip(err, -ref.LMS_ERR_CLIP, ref.LMS_ERR_CLIP)
        fix = 2.0**-self.mu_ffe * e_clip[:, None] * projection[:, taps]
        self.pending.append((self.n - 1 + ref.FFE_UPDATE_DELAY, self.c, taps, fix))
        return code, err


def decision_directed(rate, seed, gears, decoupled=False):
    plant = ref.Plant("ref100m", rate)
    segments = schedule()
    count = sum(s for s, _ in segments)
    x, codes, _ = ref.plant_input(plant, np.random.default_rng(seed), count)
    eq = Decoupled(ref.NUM_PAIRS, *gears[0]) if decoupled else ref.Equalizer(ref.NUM_PAIRS, *gears[0])
    # squared error clipped at 1, as the MSE unit takes it
    sq = np.zeros((ref.NUM_PAIRS, count))
    n = 0
    timing_end = segments[0][0] + segments[1][0]
    for symbols, gear in segments:
        eq.mu_ffe, eq.mu_dfe = gears[gear]
        for _ in range(symbols):
            if decoupled:
                eq.decouple = n >= timing_end
            _, err = eq.step(x[:, n], False)
            sq[:, n] = np.minimum(err * err, 1.0)
            n += 1
    to_db = lambda v: 10 * np.log10(v)
    last = to_db(np.mean(sq[:, -2048:], axis=1))
    # First block end of EQ at which every pair's short-term and long-term MSE
    # are below the exit threshold. The long-term average runs from the start
    # of TIMING, where the equalizer of the block has already seen ECHO and
    # NEXT, so it starts at one squared level as the clipped error there.
    short = np.zeros_like(sq)
    long_term = np.zeros_like(sq)
    acc = np.zeros(ref.NUM_PAIRS)
    acc_lt = np.ones(ref.NUM_PAIRS)
    for i in range(count):
        acc += (sq[:, i] - acc) * 2.0**-ref.MSE_SHIFT
        acc_lt += (sq[:, i] - acc_lt) * 2.0**-ref.MSE_LT_SHIFT
        short[:, i] = acc
        long_term[:, i] = acc_lt
    ends = np.arange(timing_end + BLOCK - 1, count, BLOCK)
    below = np.all(to_db(short[:, ends]) < EXIT_DB, axis=0) & np.all(to_db(long_term[:, ends]) < EXIT_DB, axis=0)
    if not below.any():
        return last, None, None
    exit_block = int(np.argmax(below)) + 1
    end = ends[exit_block - 1]
    at_exit = to_db(np.mean(sq[:, end - 2047 : end + 1], axis=1))
    return last, exit_block, at_exit


FLOAT_RUNS = {
    "register defaults": (((11, 11), (12, 12)), False),
    "DFE 2^-8": (((11, 8), (11, 8)), False),
    "second gear 2^-10 and 2^-7": (((11, 11), (10, 7)), False),
    "second gear 2^-10 and 2^-8": (((11, 11), (10, 8)), False),
    "decoupled, FFE 2^-11": (((11, 11), (11, 11)), True),
}


# LEAST-SQUARES START
SOLVE_WINDOWS = (2048, 8192)
SOLVE_TEST = 8192  # symbols after the windows on which a solution is scored
RIDGE = 1e-2  # diagonal loading, relative to the mean diagonal
PERTURB = 1e-4  # symmetric random error, relative to the largest covariance entry
# Sparse gathering: one regressor vector every SPARSE_SPACING symbols, so that
# four multipliers a pair form the 528 products of a vector in 132 cycles.
SPARSE_SPACING = 132
SPARSE_COUNTS = (256, 512, 1024)


def least_squares(rate, seed):
    """Taps solved from statistics gathered with the decisions after TIMING.

    The equalizer trains with the register defaults through TIMING, then the
    FFE line, the past decisions and the decision of each symbol are kept.
    The taps are solved from the sample covariance of a window, and from an
    approximation a design could gather more cheaply (the FFE block made
    Toeplitz from the line's autocorrelation, the decisions taken as white),
    with and without diagonal loading. Each solution is scored on later
    symbols against the decisions.
    """
    plant = ref.Plant("ref100m", rate)
    timing = TIMING_BLOCKS * BLOCK
    kept = max(max(SOLVE_WINDOWS), SPARSE_SPACING * max(SPARSE_COUNTS)) + SOLVE_TEST
    x, _, _ = ref.plant_input(plant, np.random.default_rng(seed), timing + kept)
    eq = ref.Equalizer(ref.NUM_PAIRS, 11, 11)
    line = np.zeros((ref.NUM_PAIRS, kept, ref.FFE_TAPS))
    past = np.zeros((ref.NUM_PAIRS, kept, ref.DFE_TAPS))
    target = np.zeros((ref.NUM_PAIRS, kept))
    for n in range(timing + kept):
        if n == GEAR0_BLOCKS * BLOCK:
            eq.mu_ffe = eq.mu_dfe = 12
        before = eq.a_hist.copy()
        code, _ = eq.step(x[:, n], False)
        if n >= timing:
            i = n - timing
            line[:, i] = eq.x_hist * ref.FFE_GAIN
            past[:, i] = before
            target[:, i] = np.where(code > 7, ref.TRAIN_LEVEL, -ref.TRAIN_LEVEL)
    test = slice(kept - SOLVE_TEST, kept)
    lags = np.abs(np.subtract.outer(np.arange(ref.FFE_TAPS), np.arange(ref.FFE_TAPS)))
    rows = []
    for p in range(ref.NUM_PAIRS):
        u = np.concatenate([line[p], -past[p]], axis=1)
        score = lambda w: 10 * np.log10(np.mean((u[test] @ w - target[p, test]) ** 2))
        row = {}
        for window in SOLVE_WINDOWS:
            part = slice(0, window)
            r = u[part].T @ u[part] / window
            cross = u[part].T @ target[p, part] / window
            row[("sample", window)] = score(np.linalg.solve(r, cross))
            # sensitivity: a small symmetric error in the covariance
            noise = np.random.default_rng(seed).normal(size=r.shape)
            noise = (noise + noise.T) / 2 * PERTURB * np.max(np.abs(r))
            row[("perturbed", window)] = score(np.linalg.solve(r + noise, cross))
            auto = np.array([np.mean(line[p, part, 0] * line[p, part, lag]) for lag in range(ref.FFE_TAPS)])
            approx = r.copy()
            approx[: ref.FFE_TAPS, : ref.FFE_TAPS] = auto[lags]
            approx[ref.FFE_TAPS :, ref.FFE_TAPS :] = ref.TRAIN_LEVEL**2 * np.eye(ref.DFE_TAPS)
            cross_approx = cross.copy()
            cross_approx[ref.FFE_TAPS :] = 0.0
            row[("approx", window)] = score(np.linalg.solve(approx, cross_approx))
            load = RIDGE * np.trace(approx) / len(approx) * np.eye(len(approx))
            row[("loaded", window)] = score(np.linalg.solve(approx + load, cross_approx))
        for count in SPARSE_COUNTS:
            part = slice(0, SPARSE_SPACING * count, SPARSE_SPACING)
            r = u[part].T @ u[part] / count
            cross = u[part].T @ target[p, part] / count
            row[("sparse", count)] = score(np.linalg.solve(r, cross))
        rows.append(row)
    for key in rows[0]:
        kind, window = key
        size = "vectors" if kind == "sparse" else "symbols"
        print(f"{rate:3} {kind:9} {window:5} {size}: " + " ".join(f"{r[key]:6.1f} dB" for r in rows), flush=True)


# FRACTIONAL-DELAY STAGE AHEAD OF THE FFE
# Four-tap Lagrange interpolators for delays of 0, 1/4, 1/2 and 3/4 symbol
# (one symbol of bulk delay), coefficients rounded to 2^-6 so that each is a
# sum of at most three shifted copies of the input.
STAGE_PHASES = (0.0, 0.25, 0.5, 0.75)
STAGE_TAPS = 4
STAGE_FRAC = 6
# Reference stage: a 16-tap Kaiser-windowed sinc at eighth-symbol steps,
# unquantized, to see what any digital delay could give.
IDEAL_PHASES = tuple(np.arange(8) / 8)
IDEAL_TAPS = 16


def lagrange_delay(delay, taps=STAGE_TAPS, frac=STAGE_FRAC):
    bulk = (taps - 1) // 2
    coef = np.ones(taps)
    for j in range(taps):
        for m in range(taps):
            if m != j:
                coef[j] *= (bulk + delay - m) / (j - m)
    return np.round(coef * 2**frac) / 2**frac


def sinc_delay(delay, taps=IDEAL_TAPS):
    k = np.arange(taps)
    return np.sinc(k - (taps // 2 - 1) - delay) * np.kaiser(taps, 6.0)


def phase_rules(h):
    """Cursors around the largest one, for the phase rules."""
    c = int(np.argmax(h))
    return c, h[c], h[c - 1], h[c + 1]


def fractional(channels, rates, seed, ideal):
    """Optimum and linear bound of every pair behind each phase of the stage.

    The plant's through response is symbol spaced, so the stage output is the
    input filtered by the stage, and the decision delay follows the largest
    cursor of the filtered response, as a blind start locks to it. The rules
    are evaluated on the expected cursors: "mm" picks the phase whose
    Mueller-Muller value h(+1) - h(-1), in units of the largest cursor, is
    nearest zero, and "peak" the phase with the largest cursor per unit of
    input power.
    """
    phases = IDEAL_PHASES if ideal else STAGE_PHASES
    design = sinc_delay if ideal else lagrange_delay
    for channel in channels:
        for rate in rates:
            plant = ref.Plant(channel, rate)
            x, a, n = regression(plant, seed)
            table = np.zeros((len(phases), ref.NUM_PAIRS, 2))
            mm = np.zeros((len(phases), ref.NUM_PAIRS))
            peak = np.zeros((len(phases), ref.NUM_PAIRS))
            for i, delay in enumerate(phases):
                coef = design(delay)
                filtered = lfilter(coef, 1.0, x, axis=1)
                for p in range(ref.NUM_PAIRS):
                    h = np.convolve(plant.il[p], coef)
                    c, main, pre, post = phase_rules(h)
                    mm[i, p] = (post - pre) / main
                    peak[i, p] = main / np.sqrt(np.sum(h**2))
                    r, w, jmin = optimum(filtered, a, n, p, ref.FFE_MAIN + c)
                    table[i, p] = 10 * np.log10(jmin), bound(r, w, jmin, SCHEMES["register defaults"])[0]
                print(f"{channel:8} {rate:3} delay {delay:5.3f} " + (f"{coef}" if not ideal else ""), flush=True)
                print("   optimum " + " ".join(f"{v:6.1f} dB" for v in table[i, :, 0])
                      + " | end of EQ " + " ".join(f"{v:6.1f} dB" for v in table[i, :, 1])
                      + " | mm " + " ".join(f"{v:+.2f}" for v in mm[i])
                      + " | peak " + " ".join(f"{v:.3f}" for v in peak[i]), flush=True)
            best = np.argmin(table[:, :, 1], axis=0)
            by_mm = np.argmin(np.abs(mm), axis=0)
            by_peak = np.argmax(peak, axis=0)
            for label, pick in (("best", best), ("mm rule", by_mm), ("peak rule", by_peak)):
                print(f"{channel:8} {rate:3} {label:9} phases "
                      + " ".join(f"{phases[k]:5.3f}" for k in pick) + "  end of EQ "
                      + " ".join(f"{table[k, p, 1]:6.1f} dB" for p, k in enumerate(pick)), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate", choices=["5g", "2g5"], action="append")
    parser.add_argument("--solve", action="store_true", help="score least-squares starts (about 3 minutes a rate)")
    parser.add_argument("--float", dest="float_runs", action="append", choices=list(FLOAT_RUNS),
                        help="run this scheme decision directed (about 5 minutes each)")
    parser.add_argument("--fractional", action="store_true",
                        help="bound every pair behind each phase of a fractional-delay stage (both cables)")
    parser.add_argument("--ideal", action="store_true",
                        help="with --fractional, a 16-tap windowed sinc at eighth-symbol steps instead")
    args = parser.parse_args()
    rates = args.rate or ["5g", "2g5"]
    if args.fractional:
        fractional(("ref100m", "short10m"), rates, args.seed, args.ideal)
        return 0
    if args.solve:
        for rate in rates:
            least_squares(rate, args.seed)
        return 0
    if not args.float_runs:
        linear(rates, args.seed)
        return 0
    for rate in rates:
        for name in args.float_runs:
            gears, decoupled = FLOAT_RUNS[name]
            last, exit_block, at_exit = decision_directed(rate, args.seed, gears, decoupled)
            print(f"{rate:3} {name:24} end of EQ: " + " ".join(f"{m:6.1f} dB" for m in last), flush=True)
            if exit_block:
                print(f"{'':28} exit at EQ block {exit_block}, 2,048 symbols before it: "
                      + " ".join(f"{m:6.1f} dB" for m in at_exit), flush=True)
            else:
                print(f"{'':28} no block end of EQ with every pair below the threshold", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
