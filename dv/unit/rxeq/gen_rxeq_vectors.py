#!/usr/bin/env python3
"""Stimulus and floating-point reference for the receive equalizer bench."""

import argparse
import json
import pathlib
import re
import sys

import numpy as np

# LINK
NUM_PAIRS = 4
N_TRAIN = 8000  # PAM2 symbols before the first precoded symbol
N_DATA = 3000
WINDOW = 2048  # symbols over which MSE is compared
SKEW = [3, 0, 11, 7]  # extra arrival delay per pair, in symbols
NOISE_RMS = 0.04  # at the equalizer input, in symbol units
CHANNELS = [
    [0.03, 0.65, 0.17, 0.06, 0.03, -0.01],
    [0.02, 0.68, 0.14, 0.07, 0.02, 0.01],
    [0.04, 0.62, 0.18, 0.04, -0.03, 0.02],
    [0.03, 0.66, 0.15, 0.07, 0.03, 0.00],
]
CURSOR = 1  # position of the main cursor in every channel

# CABLE PLANT RUNS
CHANNEL_DIR = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "channels"
RESIDUAL_DB = -50.0  # echo and NEXT left after cancellation, relative to their own power
TIMING_SYMBOLS = 3072  # 48 blocks of TIMING before EQ
PLANT_TRAIN = {"5g": 40000, "2g5": 24000}
# Mean magnitude at the FFE input, in levels, at which the MMSE main tap is
# 1.0, so that pair A's pinned tap is right. The hardware input is a quarter of it.
AGC_TARGET = {("ref100m", "5g"): 13.0, ("ref100m", "2g5"): 10.5, ("short10m", "5g"): 9.0,
              ("short10m", "2g5"): 9.0}
PLANT_MU = (11, 11)  # FFE and DFE step shifts
PRIME_ADVANCES = 64  # no LMS or MSE until the pipeline has primed after reset
ALIGN_PASSES = 3  # plant trainings tried until the decision delays hold
PLANT_GEAR2 = 12  # both step shifts from the --gear2 symbol on
OUTPUT_MARGIN = 64  # symbols

# EQUALIZER, as in the hardware
FFE_TAPS = 32
_RXEQ_PKG = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "rxeq" / "abt_rxeq_pkg.sv"
FFE_MAIN = int(re.search(r"FFE_MAIN\s*=\s*(\d+)", _RXEQ_PKG.read_text()).group(1))
FFE_GAIN = 4.0  # the filter sum is scaled by 4, so the input is a quarter of the level
DFE_TAPS = 24
LMS_PHASES = 8
FFE_UPDATE_DELAY = 10  # symbols from the sample of an error to the first output with its update
DFE_UPDATE_DELAY = 6
MU_FFE_SHIFT = 9  # 2^-11 of the level, as before the input scaling
MU_DFE_SHIFT = 10
TRAIN_LEVEL = 9.0
LMS_ERR_CLIP = 2.0
ERR_LIMIT = 16.0  # the slicer error saturates in s4.11
MSE_SHIFT = 7
MSE_LT_SHIFT = 13
EXPORT_TOLERANCE = 0.03  # symbol units

# FIXED-POINT INTERFACES
EQ_FRAC = 11
EQ_IN_W = 17  # s5.11 equalizer input
EQ_CODE_LIMIT = 1 << (EQ_IN_W - 1)
THP_COEF_FRAC = 10

# FORMATS OF THE EQUALIZER NOTE, fraction bits
LINE_FRAC = 9  # delay line, top 15 bits of the s5.11 input
LMS_SAMPLE_FRAC = 7
FFE_ACC_FRAC = 26
FFE_FILTER_FRAC = 12  # top 14 bits of the s1.14 tap
DFE_ACC_FRAC = 20
DFE_FILTER_FRAC = 10
OUT_FRAC = 11
ERR_LMS_FRAC = 10
MSE_FRAC = 16
FFE_LIMIT = 2.0
DFE_LIMIT = 8.0
OUT_LIMIT = 128.0


def wrap32(v):
    """Two's-complement wrap into [-16, 16)."""
    return (v + 16.0) % 32.0 - 16.0


def floor_to(value, frac):
    return np.floor(np.asarray(value) * 2.0**frac) / 2.0**frac


class Equalizer:
    """FFE and DFE of every pair with the LMS schedule and slicers of the hardware.

    Samples are FFE input values, a quarter of the level. Pinned pairs keep the main tap.
    With fixed set the filter, the LMS steps, the tap accumulators and the MSE take the
    formats of the equalizer note, otherwise everything is in floating point.
    """

    def __init__(self, pairs, mu_ffe=MU_FFE_SHIFT, mu_dfe=MU_DFE_SHIFT, pinned=(), gain=FFE_GAIN, fixed=False, prime=0):
        self.fixed = fixed
        self.prime = prime  # first steps without LMS or MSE
        self.mse_acc = np.zeros(pairs)
        self.mse_lt_acc = np.zeros(pairs)
        self.c = np.zeros((pairs, FFE_TAPS))
        self.c[:, FFE_MAIN] = 1.0
        self.b = np.zeros((pairs, DFE_TAPS))
        self.x_hist = np.zeros((pairs, FFE_TAPS))
        self.a_hist = np.zeros((pairs, DFE_TAPS))  # past training decisions, newest first
        self.n = 0
        self.mse = np.zeros(pairs)
        self.mse_lt = np.zeros(pairs)
        self.mu_ffe = mu_ffe
        self.mu_dfe = mu_dfe
        self.free_main = np.array([p not in pinned for p in range(pairs)], dtype=float)
        self.gain = gain
        self.pending = []  # updates on their way through the pipeline: (due, taps, slice, step)

    def step(self, x, modulo, dfe_on=True, cma=False):
        fixed = self.fixed
        for due, coef, taps, delta in [u for u in self.pending if u[0] == self.n]:
            coef[:, taps] += delta
            if fixed:
                limit, frac = (FFE_LIMIT, FFE_ACC_FRAC) if coef is self.c else (DFE_LIMIT, DFE_ACC_FRAC)
                np.clip(coef, -limit, limit - 2.0**-frac, out=coef)
        self.pending = [u for u in self.pending if u[0] > self.n]
        self.x_hist = np.roll(self.x_hist, 1, axis=1)
        self.x_hist[:, 0] = x
        if fixed:
            taps_used = floor_to(self.c, FFE_FILTER_FRAC)
            y = self.gain * np.einsum("ij,ij->i", taps_used, floor_to(self.x_hist, LINE_FRAC))
            y = np.clip(floor_to(y + 2.0 ** -(OUT_FRAC + 1), OUT_FRAC), -OUT_LIMIT, OUT_LIMIT - 2.0**-OUT_FRAC)
            b_used = floor_to(self.b, DFE_FILTER_FRAC)
        else:
            y = self.gain * np.einsum("ij,ij->i", self.c, self.x_hist)
            b_used = self.b
        if modulo:
            w = wrap32(y)
            code = np.floor((w + 16.0) / 2.0).astype(int)
            err = w - (2 * code - 15)
            a = np.where(y >= 0, TRAIN_LEVEL, -TRAIN_LEVEL)
        else:
            z = y - np.einsum("ij,ij->i", b_used, self.a_hist)
            if fixed:
                z = np.clip(z, -OUT_LIMIT, OUT_LIMIT - 2.0**-OUT_FRAC)
            a = np.where(z >= 0, TRAIN_LEVEL, -TRAIN_LEVEL)
            code = np.where(a > 0, 12, 3)
            err = np.clip(z - a, -ERR_LIMIT, ERR_LIMIT - (2.0**-OUT_FRAC if fixed else 0.0))

        if self.n < self.prime:
            self.a_hist = np.roll(self.a_hist, 1, axis=1)
            self.a_hist[:, 0] = a
            self.n += 1
            return code, err

        phase = self.n % LMS_PHASES
        lanes = FFE_TAPS // LMS_PHASES
        taps = slice(phase * lanes, (phase + 1) * lanes)
        if cma:
            e_clip = np.clip(y * (y * y - TRAIN_LEVEL**2) / 128.0, -LMS_ERR_CLIP, LMS_ERR_CLIP)
        else:
            e_clip = np.clip(err, -LMS_ERR_CLIP, LMS_ERR_CLIP)
        if fixed:
            # error in s1.10 and sample in s4.7, the step shifted down into s1.26
            err_code = np.clip(np.floor(e_clip * 2.0**ERR_LMS_FRAC), -(2 << ERR_LMS_FRAC), (2 << ERR_LMS_FRAC) - 1)
            product = err_code[:, None] * np.floor(self.x_hist[:, taps] * 2.0**LMS_SAMPLE_FRAC)
            scale = 2.0 ** (FFE_ACC_FRAC - ERR_LMS_FRAC - LMS_SAMPLE_FRAC - self.mu_ffe)
            step = np.floor(product * scale) * 2.0**-FFE_ACC_FRAC
        else:
            step = 2.0**-self.mu_ffe * e_clip[:, None] * self.x_hist[:, taps]
        if phase * lanes <= FFE_MAIN < (phase + 1) * lanes:
            step[:, FFE_MAIN - phase * lanes] *= self.free_main
        self.pending.append((self.n + FFE_UPDATE_DELAY, self.c, taps, -step))
        if dfe_on and not modulo:
            lanes = DFE_TAPS // LMS_PHASES
            taps = slice(phase * lanes, (phase + 1) * lanes)
            if fixed:
                product = np.floor(err * 2.0**OUT_FRAC)[:, None] * np.sign(self.a_hist[:, taps])
                delta = np.floor(product * 2.0 ** (DFE_ACC_FRAC - OUT_FRAC - self.mu_dfe)) * 2.0**-DFE_ACC_FRAC
            else:
                delta = 2.0**-self.mu_dfe * err[:, None] * np.sign(self.a_hist[:, taps])
            self.pending.append((self.n + DFE_UPDATE_DELAY, self.b, taps, delta))
        self.a_hist = np.roll(self.a_hist, 1, axis=1)
        self.a_hist[:, 0] = a

        if fixed:
            # squares truncated to u0.16, accumulators in whole LSBs
            sq = np.floor(np.minimum(err * err, 1.0 - 2.0**-MSE_FRAC) * 2.0**MSE_FRAC)
            self.mse_acc += sq - np.floor(self.mse_acc / 2.0**MSE_SHIFT)
            self.mse_lt_acc += sq - np.floor(self.mse_lt_acc / 2.0**MSE_LT_SHIFT)
            self.mse = np.floor(self.mse_acc / 2.0**MSE_SHIFT) * 2.0**-MSE_FRAC
            self.mse_lt = np.floor(self.mse_lt_acc / 2.0**MSE_LT_SHIFT) * 2.0**-MSE_FRAC
        else:
            sq = np.minimum(err * err, 1.0)
            self.mse += (sq - self.mse) * 2.0**-MSE_SHIFT
            self.mse_lt += (sq - self.mse_lt) * 2.0**-MSE_LT_SHIFT
        self.n += 1
        return code, err


def thp(levels, b, history):
    """Precoder of the partner: v = wrap(x - sum b_k v(n-k))."""
    v_hist = list(history)  # newest first
    out = []
    for x in levels:
        fb = sum(bk * vk for bk, vk in zip(b, v_hist))
        v = wrap32(x - fb)
        out.append(v)
        v_hist = [v] + v_hist[:-1]
    return np.array(out)


def pair_symbols(rng, pre):
    """Training codes, data codes and noise of every pair, in a fixed draw order."""
    pairs = []
    for _ in range(NUM_PAIRS):
        train_codes = np.where(rng.integers(0, 2, N_TRAIN + pre) > 0, 12, 3)
        data_codes = rng.integers(0, 16, N_DATA)
        noise = rng.normal(0.0, NOISE_RMS, N_TRAIN + N_DATA + pre)
        pairs.append((train_codes, data_codes, noise))
    return pairs


def received(p, train_codes, data_codes, noise, b):
    """Equalizer input of one pair with the partner precoding data with taps b."""
    train_levels = 2.0 * train_codes - 15.0
    history = list(train_levels[::-1][:DFE_TAPS])
    v_data = thp(2.0 * data_codes - 15.0, b, history)
    v_all = np.concatenate([train_levels, v_data])
    x = np.convolve(v_all, CHANNELS[p])[: len(noise)] + noise
    return quantize_input(x / FFE_GAIN)


def quantize_input(x):
    """FFE input in s5.11, saturating as the AGC does."""
    return np.clip(np.round(x * 2**EQ_FRAC), -EQ_CODE_LIMIT, EQ_CODE_LIMIT - 1) / 2**EQ_FRAC


def signed(value, bits):
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def write_input(out, x_all, pre):
    """One line per arrival index with pair 3 first. Index m carries symbol m - SKEW[p]."""
    n_total = N_TRAIN + N_DATA
    with open(out / "rxeq_in.hex", "w") as f:
        for m in range(n_total):
            word = 0
            for p in range(NUM_PAIRS):
                j = m - SKEW[p] + pre
                v = int(np.clip(np.round(x_all[p][j] * 2**EQ_FRAC), -EQ_CODE_LIMIT, EQ_CODE_LIMIT - 1)) if m >= SKEW[p] else 0
                word |= (v & (2 * EQ_CODE_LIMIT - 1)) << (EQ_IN_W * p)
            f.write(f"{word:017x}\n")


def check_export(taps_file):
    """DFE taps against the post-cursors of hardware FFE and channel. Returns the DFE taps."""
    words = [int(line, 16) for line in pathlib.Path(taps_file).read_text().split()]
    per_pair = DFE_TAPS + FFE_TAPS
    assert len(words) == NUM_PAIRS * per_pair, "tap file has the wrong length"
    dfe = []
    failures = 0
    for p in range(NUM_PAIRS):
        chunk = words[p * per_pair : (p + 1) * per_pair]
        b = np.array([signed(w, 14) for w in chunk[:DFE_TAPS]]) / 2**THP_COEF_FRAC
        c = np.array([signed(w, 16) for w in chunk[DFE_TAPS:]]) / 2**14
        g = np.convolve(c, CHANNELS[p])
        main = FFE_MAIN + CURSOR
        worst_post = float(np.max(np.abs(b - g[main + 1 : main + 1 + DFE_TAPS])))
        worst_pre = float(np.max(np.abs(g[:main])))
        print(
            f"pair {p}: main cursor {g[main]:.4f}, worst precursor {worst_pre:.4f}, "
            f"worst DFE tap against post-cursor {worst_post:.4f}"
        )
        if abs(g[main] - 1.0) > EXPORT_TOLERANCE or worst_pre > EXPORT_TOLERANCE or worst_post > EXPORT_TOLERANCE:
            print(f"pair {p}: exported taps do not match the equalized channel")
            failures += 1
        dfe.append(b)
    return dfe, failures


# CABLE PLANT
class Plant:
    """Through, echo and NEXT responses of one committed channel, in ADC LSB per DAC LSB."""

    def __init__(self, name, rate):
        stem = CHANNEL_DIR / f"{name}_{rate}"
        self.meta = json.loads(stem.with_suffix(".json").read_text())
        load = lambda kind: np.loadtxt(f"{stem}_{kind}.txt", comments="#")
        self.il = load("il").reshape(NUM_PAIRS, -1)
        self.echo = load("echo").reshape(NUM_PAIRS, -1)
        self.next = load("next").reshape(NUM_PAIRS, NUM_PAIRS - 1, -1)
        self.cursor = [int(np.argmax(h)) for h in self.il]
        self.target = AGC_TARGET[(name, rate)]


def plant_input(plant, rng, count, residual_db=RESIDUAL_DB):
    """Partner PAM2 through the cable, residual echo and NEXT, noise and ADC rounding.

    Returns the FFE input of every pair (a quarter of the level), the partner's
    codes and the AGC gain in levels per ADC LSB. The gain makes the mean
    magnitude equal to the plant's target, as a settled AGC does.
    """
    dac_unit = 32  # DAC LSB per level
    settle = plant.il.shape[1] + plant.echo.shape[1]
    total = count + settle
    codes = np.where(rng.integers(0, 2, (NUM_PAIRS, total)) > 0, 12, 3)
    local = TRAIN_LEVEL * dac_unit * rng.choice([-1.0, 1.0], (NUM_PAIRS, total))
    noise = rng.normal(0.0, plant.meta["noise_rms_lsb"], (NUM_PAIRS, total))
    x = np.zeros((NUM_PAIRS, count))
    gain = np.zeros(NUM_PAIRS)
    for p in range(NUM_PAIRS):
        adc = np.convolve((2.0 * codes[p] - 15.0) * dac_unit, plant.il[p])[:total]
        crosstalk = np.convolve(local[p], plant.echo[p])[:total]
        for k, q in enumerate([q for q in range(NUM_PAIRS) if q != p]):
            crosstalk += np.convolve(local[q], plant.next[p, k])[:total]
        adc = np.round(adc + crosstalk * 10 ** (residual_db / 20) + noise[p])[settle:]
        gain[p] = plant.target / np.mean(np.abs(adc))
        x[p] = quantize_input(adc * gain[p] / FFE_GAIN)
    return x, codes[:, settle:], gain


def train_plant(x, mu, pinned, gear2=None, starts=None):
    """Reference training on the plant, FFE and DFE from the first symbol as in TIMING and EQ.

    gear2 is (symbol, shift): both steps change to 2^-shift from that symbol on. Without
    starts every pair starts at sample 0 and adapts at once. With starts, pair p starts
    at sample starts[p] as the hardware does after reset: no LMS and no MSE for the first
    PRIME_ADVANCES symbols, LMS phases counted from its own first symbol, and gear2 counted
    from there too. Outputs before a pair's start are zero.
    """
    pairs, count = x.shape
    codes = np.zeros((pairs, count), dtype=int)
    errs = np.zeros((pairs, count))
    mse = np.zeros((pairs, count))
    mse_lt = np.zeros((pairs, count))
    groups = [(list(range(pairs)), 0)] if starts is None else [([p], starts[p]) for p in range(pairs)]
    for rows, start in groups:
        eq = Equalizer(len(rows), mu[0], mu[1], [i for i, p in enumerate(rows) if p in pinned], fixed=True,
                       prime=0 if starts is None else PRIME_ADVANCES)
        for n in range(count - start):
            if gear2 and n == gear2[0]:
                eq.mu_ffe = eq.mu_dfe = gear2[1]
            codes[rows, start + n], errs[rows, start + n] = eq.step(x[rows, start + n], False)
            mse[rows, start + n] = eq.mse
            mse_lt[rows, start + n] = eq.mse_lt
    return codes, errs, mse, mse_lt


def decision_delays(plant, dec, codes, count, pre):
    """Delay from each pair's symbols to its decisions, from the decisions at the end of training."""
    delays = []
    for p in range(NUM_PAIRS):
        candidates = range(FFE_MAIN + plant.cursor[p] - 2, FFE_MAIN + plant.cursor[p] + 3)
        tail = lambda d: np.sum(dec[p, count + pre - WINDOW :] != codes[p, count + pre - WINDOW - d : count + pre - d])
        delays.append(min(candidates, key=tail))
    return delays


def plant_vectors(args, out, rng):
    """Blind training on a committed channel: input, expected codes and reference MSE."""
    plant = Plant(args.channel, args.rate)
    count = args.symbols or PLANT_TRAIN[args.rate]
    pre = max(SKEW) + FFE_TAPS
    gear2 = (args.gear2, PLANT_GEAR2) if args.gear2 else None
    x, codes, _ = plant_input(plant, rng, count + pre)

    # Symbol j of pair p is decided on sample j + delay. A pair whose first two
    # cursors are nearly equal may settle one symbol either side of its peak,
    # so the delay is taken from the decisions at the end of training. The
    # hardware input of pair p starts at sample pre - SKEW[p] + delay - base, so
    # the reference is trained again from there until the delays hold.
    failures = 0
    dec, _, _, _ = train_plant(x, PLANT_MU, pinned=(0,), gear2=(gear2[0] + pre, gear2[1]) if gear2 else None)
    delays = decision_delays(plant, dec, codes, count, pre)
    for attempt in range(ALIGN_PASSES):
        base = min(delays)
        starts = [pre - SKEW[p] + delays[p] - base for p in range(NUM_PAIRS)]
        dec, _, mse, mse_lt = train_plant(x, PLANT_MU, pinned=(0,), gear2=gear2, starts=starts)
        aligned = decision_delays(plant, dec, codes, count, pre)
        if aligned == delays:
            break
        if attempt == ALIGN_PASSES - 1:
            print(f"reference decision delays do not settle: {delays} give {aligned}")
            failures += 1
        else:
            delays = aligned

    first_clean = 0
    for p in range(NUM_PAIRS):
        delay = delays[p]
        first = starts[p] + PRIME_ADVANCES
        wrong = first - delay + np.nonzero(dec[p, first:] != codes[p, first - delay : count + pre - delay])[0]
        last_wrong = int(wrong[-1]) - pre if len(wrong) else -pre
        first_clean = max(first_clean, last_wrong + 1)
        print(f"pair {p}: decision delay {delay}, {len(wrong)} wrong decisions, last at symbol {last_wrong}")
    # The symbol at which decisions settle moves by thousands of symbols when
    # the LMS start moves by a few, so the bench checks the second half alone.
    check_from = max(first_clean + 256, count // 2)
    if check_from > count - 2 * WINDOW:
        print("reference decisions are not clean over the last part of training")
        failures += 1

    # Every pair's input is advanced by its extra delay, so that the pair
    # offsets follow the arrival skews alone.
    x_out = [np.concatenate([x[p][starts[p] :], np.zeros(starts[p])]) for p in range(NUM_PAIRS)]
    write_input_plain(out, x_out, count)
    with open(out / "rxeq_codes.hex", "w") as f:
        for n in range(count):
            word = 0
            for p in range(NUM_PAIRS):
                word |= int(codes[p, n + pre]) << (4 * p)
            f.write(f"{word:04x}\n")

    # MSE by decided symbol, over the last window of training. The window ends
    # OUTPUT_MARGIN symbols early, because the bench records no output for the
    # last input samples, which are still in the pipeline when the input ends.
    report = []
    end = count - base - max(SKEW) - OUTPUT_MARGIN
    for p in range(NUM_PAIRS):
        trace = mse[p, pre + delays[p] :]
        trace_lt = mse_lt[p, pre + delays[p] :]
        report.append(dict(mean=float(np.mean(trace[end - WINDOW : end])), lt=float(trace_lt[end - 1])))
        print(f"pair {p}: MSE {10 * np.log10(report[-1]['mean']):6.1f} dB over the last {WINDOW} symbols")

    def u16(v):
        return int(min(round(v * 2**16), 0xFFFF))

    words = [count, count, WINDOW, end, PLANT_MU[0], PLANT_MU[1]]
    words += [u16(r["mean"]) for r in report] * 2 + [u16(r["lt"]) for r in report]
    words += SKEW + [TIMING_SYMBOLS, check_from]
    words += [args.gear2, PLANT_GEAR2] if args.gear2 else [0, 0]
    (out / "rxeq_ref.hex").write_text("".join(f"{w:08x}\n" for w in words))
    return failures


def write_input_plain(out, x_all, count):
    """One line per arrival index with pair 3 first, from per-pair sample lists."""
    with open(out / "rxeq_in.hex", "w") as f:
        for m in range(count):
            word = 0
            for p in range(NUM_PAIRS):
                v = int(np.clip(np.round(x_all[p][m] * 2**EQ_FRAC), -EQ_CODE_LIMIT, EQ_CODE_LIMIT - 1))
                word |= (v & (2 * EQ_CODE_LIMIT - 1)) << (EQ_IN_W * p)
            f.write(f"{word:017x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir", help="folder for the vector files")
    parser.add_argument("--seed", type=int, default=1, help="the same seed gives the same symbols and noise")
    parser.add_argument(
        "--precode-taps",
        help="taps exported by the hardware, 24 DFE taps (s3.10) then 32 FFE taps (s1.14) a pair; "
        "the script checks them against the channel and rewrites the input with the partner "
        "precoding with them",
    )
    parser.add_argument("--channel", help="train blind on this committed channel (ref100m, short10m)")
    parser.add_argument("--rate", default="5g", choices=["5g", "2g5"], help="rate of the committed channel")
    parser.add_argument("--symbols", type=int, help="training length on a committed channel")
    parser.add_argument("--gear2", type=int, default=0,
                        help="input symbol from which both steps of the plant training are 2^-12")
    args = parser.parse_args()
    out = pathlib.Path(args.out_dir)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    if args.channel:
        return 1 if plant_vectors(args, out, rng) else 0

    n_total = N_TRAIN + N_DATA
    delay = FFE_MAIN + CURSOR  # symbol j is decided on sample j + delay
    pre = max(SKEW) + len(CHANNELS[0])
    n_first = N_TRAIN + pre  # sample index of the first precoded symbol
    pairs = pair_symbols(rng, pre)

    if args.precode_taps:
        dfe, failures = check_export(args.precode_taps)
        x_all = [received(p, *pairs[p], dfe[p]) for p in range(NUM_PAIRS)]
        write_input(out, x_all, pre)
        return 1 if failures else 0

    x_all = []
    report = []
    for p, (train_codes, data_codes, noise) in enumerate(pairs):
        # Training, then the reference precodes with its own taps
        eq = Equalizer(1, fixed=True)
        x_train = received(p, train_codes, data_codes, noise, np.zeros(DFE_TAPS))
        mse_trace = np.zeros(n_total + pre)
        for j in range(n_first):
            eq.step(x_train[j : j + 1], False)
            mse_trace[j] = eq.mse[0]
        b_export = np.round(eq.b[0] * 2**THP_COEF_FRAC) / 2**THP_COEF_FRAC
        x = received(p, train_codes, data_codes, noise, b_export)
        assert np.allclose(x[:n_first], x_train[:n_first])

        # Data, switching to the modulo slicer at the first data decision
        data_errors = 0
        mse_lt_train = eq.mse_lt[0]
        for j in range(n_first, n_total + pre):
            decided = j - delay
            modulo = decided >= n_first
            code, _ = eq.step(x[j : j + 1], modulo)
            code = int(code[0])
            mse_trace[j] = eq.mse[0]
            if decided == n_first - 1:
                mse_lt_train = eq.mse_lt[0]
            if modulo:
                data_errors += int(code != data_codes[decided - n_first])
            else:
                data_errors += int(code != train_codes[decided])

        # MSE averaged by decided symbol, as the bench sees it at the outputs
        by_decision = mse_trace[delay:]
        mean_train = float(np.mean(by_decision[n_first - WINDOW : n_first]))
        data_end = n_total + pre - delay - max(SKEW)  # the most skewed pair is cut short here
        mean_data = float(np.mean(by_decision[data_end - WINDOW : data_end]))
        x_all.append(x_train)
        report.append(
            dict(mean_train=mean_train, mean_data=mean_data, mse_lt_train=mse_lt_train,
                 data_errors=data_errors, b=b_export)
        )

    # Until the bench has the hardware taps, the data section is sent unprecoded
    write_input(out, x_all, pre)

    # EXPECTED CODES by common symbol index, pair 3 first
    with open(out / "rxeq_codes.hex", "w") as f:
        for n in range(n_total):
            word = 0
            for p, (train_codes, data_codes, _) in enumerate(pairs):
                code = train_codes[n + pre] if n < N_TRAIN else data_codes[n - N_TRAIN]
                word |= int(code) << (4 * p)
            f.write(f"{word:04x}\n")

    # SCALARS, one hex word a line in the order the bench reads them
    def u16(v):
        return int(min(round(v * 2**16), 0xFFFF))

    words = [n_total, N_TRAIN, WINDOW, n_total - delay - max(SKEW), MU_FFE_SHIFT, MU_DFE_SHIFT]
    for key in ["mean_train", "mean_data", "mse_lt_train"]:
        words += [u16(r[key]) for r in report]
    words += SKEW + [0, 0, 0, 0]
    (out / "rxeq_ref.hex").write_text("".join(f"{w:08x}\n" for w in words))

    for p, r in enumerate(report):
        print(
            f"pair {p}: training MSE {10 * np.log10(r['mean_train']):6.1f} dB, "
            f"data MSE {10 * np.log10(r['mean_data']):6.1f} dB, "
            f"decision errors {r['data_errors']}"
        )
    return 1 if any(r["data_errors"] for r in report) else 0


if __name__ == "__main__":
    sys.exit(main())
