#!/usr/bin/env python3
"""Stimulus and expected values of the whole-canceller bench (tb_canc_chain).

conv: the 100 m channel's echo and NEXT responses are loaded as coefficients, and the
cancelled output must equal 16 (rx - y), where y is the linear convolution of the DAC codes
with the taps that the coefficients hold.
train: echo and NEXT training from zero on the same channel, with the cancellation of the
bench's model of the same algorithm (test_canc_convergence.train_on) as the reference.
"""

import argparse
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import canc_model as cm  # noqa: E402
import gen_vectors as gv  # noqa: E402
import test_canc_convergence as conv  # noqa: E402
import test_canc_resolution as res  # noqa: E402

ADC_MAX = (1 << 11) - 1
R_FRAC = 4  # r is s11.4
DAC_W = 10
LOAD_SWEEP = 3  # sweep whose coefficient writes the bench replaces
TX_EXP = 1  # exponent of every TX spectrum from the transform unit
STEP_SHIFT = 2  # training step in ADC LSB units, as in the model
SETTLE_DB = 16  # blocks averaged for a cancellation figure


def slot_bins():
    """Bin carried by each slot of the transform's stream order (slot 0 also has bin 64)."""
    bins = [0, 32]
    for period in range(1, 32):
        if period < 16:
            bins += [32 - 2 * period, 32 + 2 * period]
        else:
            bins += [2 * (period - 16) + 1, 63 - 2 * (period - 16)]
    return bins


def write_hex(path, values, digits):
    mask = (1 << (4 * digits)) - 1
    path.write_text("".join(f"{int(v) & mask:0{digits}x}\n" for v in values))


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def held_convolution(tx, held, active):
    """Estimate of every pair from the first 64 held taps of each active partition."""
    length = tx.shape[1]
    out = np.zeros((cm.PAIRS, length))
    for pair in range(cm.PAIRS):
        for part in range(cm.PARTS):
            if not active[pair * cm.PARTS + part]:
                continue
            response = np.concatenate([np.zeros(64 * cm.part_delay(part)), held[pair, part, :64]])
            out[pair] += np.convolve(tx[cm.part_source(pair, part)], response)[:length]
    return out


def conv_scenario(rate, blocks, rng, folder):
    taps, active = res.channel_taps(rate)
    coef, held = res.load_coefficients(taps)
    tx = rng.integers(-512, 512, (cm.PAIRS, blocks * 64))
    echo, cross = conv.channel(rate)
    rx = np.clip(np.round(conv.crosstalk(tx.astype(float), echo, cross)), -ADC_MAX - 1, ADC_MAX)
    wanted = np.round((rx - held_convolution(tx.astype(float), held, active)) * 2**R_FRAC)
    # The coefficient RAM is addressed by stream slot, and coef is indexed by bin.
    stream = [[coef[lane][b] for b in slot_bins()] for lane in range(cm.LANES)]
    write_hex(folder / "coef.hex", [gv.coef_word(stream, slot) for slot in range(cm.SLOTS)], 560)
    write_hex(folder / "expect.hex", [pack(wanted[:, k], 16) for k in range(tx.shape[1])], 16)
    return tx, rx, {"load_sweep": LOAD_SWEEP, "check_from": LOAD_SWEEP + 4}


def train_scenario(rate, blocks, rng, folder):
    tx = (rng.integers(0, 16, size=(cm.PAIRS, blocks * 64)) * 2 - 15) * 32
    echo, cross = conv.channel(rate)
    rx = np.clip(np.round(conv.crosstalk(tx.astype(float), echo, cross)), -ADC_MAX - 1, ADC_MAX)
    # A constraint result reaches the sweep 5 blocks after its launch at 5G and 3 at 2.5G.
    history = conv.train_on(tx, rx, blocks, STEP_SHIFT, rate_2g5=rate == "2g5", tx_exp=TX_EXP,
                            con_delay=5 if rate == "5g" else 3)
    final = float(np.mean(history[-SETTLE_DB:]))
    (folder / "model_db.txt").write_text("".join(f"{v:.2f}\n" for v in history))
    print(f"model cancellation over the last {SETTLE_DB} blocks: {final:.1f} dB")
    return tx, rx, {"model_db_x100": int(round(100 * final)), "step_shift": STEP_SHIFT + R_FRAC}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", choices=["conv", "train"], required=True)
    parser.add_argument("--rate", choices=["5g", "2g5"], default="5g")
    parser.add_argument("--blocks", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    scenario = conv_scenario if args.scenario == "conv" else train_scenario
    tx, rx, params = scenario(args.rate, args.blocks, rng, folder)
    write_hex(folder / "tx.hex", [pack(tx[:, k], DAC_W) for k in range(tx.shape[1])], 10)
    write_hex(folder / "rx.hex", [pack(rx[:, k], 12) for k in range(rx.shape[1])], 12)
    params.update({"blocks": args.blocks, "rate_2g5": int(args.rate == "2g5"),
                   "settle_db": SETTLE_DB})
    (folder / "params.txt").write_text("".join(f"{key} {value}\n" for key, value in params.items()))


if __name__ == "__main__":
    main()
