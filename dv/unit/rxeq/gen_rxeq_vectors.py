#!/usr/bin/env python3
"""Stimulus and floating-point reference for the receive equalizer bench."""

import argparse
import pathlib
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

# EQUALIZER, as in the hardware
FFE_TAPS = 32
FFE_MAIN = 6
DFE_TAPS = 24
LMS_PHASES = 8
MU_FFE_SHIFT = 11
MU_DFE_SHIFT = 10
TRAIN_LEVEL = 9.0
LMS_ERR_CLIP = 2.0
MSE_SHIFT = 7
MSE_LT_SHIFT = 13
EXPORT_TOLERANCE = 0.03  # symbol units

# FIXED-POINT INTERFACES
EQ_FRAC = 11
THP_COEF_FRAC = 10


def wrap32(v):
    """Two's-complement wrap into [-16, 16)."""
    return (v + 16.0) % 32.0 - 16.0


class Equalizer:
    """Floating-point FFE and DFE with the LMS schedule and slicers of the hardware."""

    def __init__(self):
        self.c = np.zeros(FFE_TAPS)
        self.c[FFE_MAIN] = 1.0
        self.b = np.zeros(DFE_TAPS)
        self.x_hist = np.zeros(FFE_TAPS)
        self.a_hist = np.zeros(DFE_TAPS)  # past training decisions, newest first
        self.n = 0
        self.mse = 0.0
        self.mse_lt = 0.0

    def step(self, x, modulo):
        self.x_hist = np.roll(self.x_hist, 1)
        self.x_hist[0] = x
        y = float(self.c @ self.x_hist)
        if modulo:
            w = wrap32(y)
            code = int(np.floor((w + 16.0) / 2.0))
            level = 2 * code - 15
            err = w - level
            a = TRAIN_LEVEL if y >= 0 else -TRAIN_LEVEL
        else:
            z = y - float(self.b @ self.a_hist)
            a = TRAIN_LEVEL if z >= 0 else -TRAIN_LEVEL
            code = 12 if a > 0 else 3
            err = z - a

        phase = self.n % LMS_PHASES
        lanes = FFE_TAPS // LMS_PHASES
        e_clip = float(np.clip(err, -LMS_ERR_CLIP, LMS_ERR_CLIP))
        for k in range(phase * lanes, (phase + 1) * lanes):
            self.c[k] -= 2.0 ** -MU_FFE_SHIFT * e_clip * self.x_hist[k]
        if not modulo:
            lanes = DFE_TAPS // LMS_PHASES
            for k in range(phase * lanes, (phase + 1) * lanes):
                self.b[k] += 2.0 ** -MU_DFE_SHIFT * err * np.sign(self.a_hist[k])
        self.a_hist = np.roll(self.a_hist, 1)
        self.a_hist[0] = a

        sq = min(err * err, 1.0)
        self.mse += (sq - self.mse) * 2.0 ** -MSE_SHIFT
        self.mse_lt += (sq - self.mse_lt) * 2.0 ** -MSE_LT_SHIFT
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
    return np.round(x * 2**EQ_FRAC) / 2**EQ_FRAC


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
                v = int(np.clip(np.round(x_all[p][j] * 2**EQ_FRAC), -32768, 32767)) if m >= SKEW[p] else 0
                word |= (v & 0xFFFF) << (16 * p)
            f.write(f"{word:016x}\n")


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
    args = parser.parse_args()
    out = pathlib.Path(args.out_dir)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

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
        eq = Equalizer()
        x_train = received(p, train_codes, data_codes, noise, np.zeros(DFE_TAPS))
        mse_trace = np.zeros(n_total + pre)
        for j in range(n_first):
            eq.step(x_train[j], False)
            mse_trace[j] = eq.mse
        b_export = np.round(eq.b * 2**THP_COEF_FRAC) / 2**THP_COEF_FRAC
        x = received(p, train_codes, data_codes, noise, b_export)
        assert np.allclose(x[:n_first], x_train[:n_first])

        # Data, switching to the modulo slicer at the first data decision
        data_errors = 0
        mse_lt_train = eq.mse_lt
        for j in range(n_first, n_total + pre):
            decided = j - delay
            modulo = decided >= n_first
            code, _ = eq.step(x[j], modulo)
            mse_trace[j] = eq.mse
            if decided == n_first - 1:
                mse_lt_train = eq.mse_lt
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
    words += SKEW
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
