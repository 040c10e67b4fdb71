#!/usr/bin/env python3
"""Output shift rules of the filter bank against sudden peaks, on long runs of the model.

The channel's own echo and NEXT responses are loaded as coefficients, as in the resolution
test, and long runs of DAC codes go through the bit-true TX FFT and filter bank sums. TX is
like DATA (uniform codes over the 10-bit range, as the precoder output) or like training (PAM2
at +-9 levels). For every block the script records the exact sums, then applies each shift rule
to the same sums and gives the saturated output slots and blocks, and the ceiling of the
estimate after the fine output IFFT against the convolution with the held taps.

  python3 dv/model/fbank_exp_study.py > dv/model/fbank_exp_study.txt
  python3 dv/model/fbank_exp_study.py --rates 524288 > dv/model/fbank_exp_rates.txt

The second form runs the DATA cases alone for longer, for the rate of saturated blocks that
each margin leaves, with the overshoot and the error added to the estimate of each.
"""

import argparse

import numpy as np
from scipy.signal import fftconvolve

import abt_bank as bank
import abt_plant as plant
import abt_xform as xf

SETTLE = 12
TX_EXP = -6
TRAIN_CODE = 9 * 32  # PAM2 training level in DAC LSB


# SUMS OF A LONG RUN
def channel_taps(channel, active):
    taps = np.zeros((4, bank.PARTS, 64))
    for pair in range(4):
        others = [s for s in range(4) if s != pair]
        for j in np.flatnonzero(active):
            src, d = bank.part_source(pair, j), bank.part_delay(j)
            source = channel.echo[pair] if j < bank.NEXT_BASE else channel.next[pair, others.index(src)]
            taps[pair, j] = source[64 * d : 64 * (d + 1)]
    return taps


def tx_codes(kind, blocks, rng):
    if kind == "data":
        return rng.integers(-512, 512, (4, blocks * 64))
    return rng.choice([-TRAIN_CODE, TRAIN_CODE], (4, blocks * 64))


def run_sums(name, rate, kind, blocks, seed, with_reference=True):
    """Exact 32-bit sums of every block, (4, blocks, 64) each, with the codes and reference."""
    channel = plant.Channel(name, rate)
    active = bank.active_set(rate, 8)
    model = bank.Bank()
    bank.load_taps(model, channel_taps(channel, active))
    held = bank.held_taps(model)
    dac = tx_codes(kind, blocks, np.random.default_rng(seed))

    # TX spectra of every block, stored as the bank stores them
    codes = dac.reshape(4, blocks, 64)
    previous = np.concatenate([np.zeros((4, 1, 64), dtype=np.int64), codes[:, :-1]], axis=1)
    window = np.concatenate([previous, codes], axis=2) * 64
    tx_re, tx_im, tx_exp = xf.forward_int(window[..., 0::2], window[..., 1::2], np.full((4, blocks), TX_EXP))
    tx_re, tx_im = xf.slots_to_bin_order(tx_re, tx_im)
    assert np.all(tx_exp == tx_exp[0, 0])
    half = 1 << (bank.SPEC_ROUND - 1)
    x_re = bank.saturate(bank.floor_shift(tx_re + half, bank.SPEC_ROUND), bank.SPEC_W)
    x_im = bank.saturate(bank.floor_shift(tx_im + half, bank.SPEC_ROUND), bank.SPEC_W)

    # every stored exponent is the same, so no lane is aligned
    sum_re = np.zeros((4, blocks, 64), dtype=np.int64)
    sum_im = np.zeros((4, blocks, 64), dtype=np.int64)
    for pair in range(4):
        for j in np.flatnonzero(active):
            src, d = bank.part_source(pair, j), bank.part_delay(j)
            xr = np.zeros((blocks, 64), dtype=np.int64)
            xi = np.zeros((blocks, 64), dtype=np.int64)
            xr[d:], xi[d:] = x_re[src, : blocks - d], x_im[src, : blocks - d]
            wr, wi = model.coef_re[pair, j], model.coef_im[pair, j]
            pr = wr * xr - wi * xi
            pi = wr * xi + wi * xr
            pr[:, 0] = wr[0] * xr[:, 0]
            pi[:, 0] = wi[0] * xi[:, 0]
            sum_re[pair] += pr >> bank.PROD_DROP
            sum_im[pair] += pi >> bank.PROD_DROP

    reference = np.zeros((4, blocks * 64))
    for pair in range(4 if with_reference else 0):
        for j in np.flatnonzero(active):
            src, d = bank.part_source(pair, j), bank.part_delay(j)
            full = np.concatenate([np.zeros(64 * d), held[pair, j, :64]])
            reference[pair] += fftconvolve(dac[src].astype(float), full)[: dac.shape[1]]
    base = int(tx_exp[0, 0]) + bank.SPEC_ROUND - bank.SUM_LSB
    return {"re": sum_re, "im": sum_im, "ref": reference, "base": base, "tx_re": x_re, "tx_im": x_im}


def magnitude(values):
    """v for v >= 0 and -v - 1 below, so that the width is magnitude.bit_length() + 1."""
    return np.where(values >= 0, values, ~values)


# SHIFT RULES
# Each rule maps the peak magnitudes of one pair's blocks to the shift of every block. The sum
# LSB exponent is the same in every block here, so it cancels from the rules but the level's.
def widths(peak):
    return np.array([int(v).bit_length() + 1 for v in peak])


def rule_target(target):
    def shifts(peak, lsb):
        s = np.full(peak.size, bank.RESET_SHIFT)
        s[1:] = np.clip(widths(peak)[:-1] - target, 0, bank.MAX_SHIFT)
        return s
    return shifts


def rule_hold(blocks):
    """Largest width of the last few blocks."""
    def shifts(peak, lsb):
        width = widths(peak)
        s = np.full(peak.size, bank.RESET_SHIFT)
        for m in range(1, peak.size):
            s[m] = min(max(width[max(0, m - blocks) : m].max() - 15, 0), bank.MAX_SHIFT)
        return s
    return shifts


def rule_upper(fraction):
    """One more bit where the previous peak lies at or above a fraction of its width's range."""
    def shifts(peak, lsb):
        width = widths(peak)
        extra = (peak >= np.floor(fraction * 2.0 ** (width - 1))).astype(int)
        s = np.full(peak.size, bank.RESET_SHIFT)
        s[1:] = np.clip(width[:-1] + extra[:-1] - 15, 0, bank.MAX_SHIFT)
        return s
    return shifts


def rule_after_saturation(blocks):
    """Peak target 14 for some blocks after a block that saturated."""
    def shifts(peak, lsb):
        width = widths(peak)
        s = np.full(peak.size, bank.RESET_SHIFT)
        guard = 0
        for m in range(1, peak.size):
            s[m] = min(max(width[m - 1] - (14 if guard else 15), 0), bank.MAX_SHIFT)
            guard = max(guard - 1, 0)
            if (((2 * int(peak[m])) >> int(s[m])) + 1) >> 1 > 32767:
                guard = blocks
        return s
    return shifts


def rule_level(margin):
    """The filter bank model's own rule, the previous peak and the slow level (margin in eighths)."""
    def shifts(peak, lsb):
        state = bank.OutputShift(margin, 16)
        s = np.zeros(peak.size, dtype=np.int64)
        for m in range(peak.size):
            s[m] = state.next(lsb)
            state.push(int(peak[m]), lsb)
        return s
    return shifts


RULES = {
    "previous peak alone": rule_level(None),
    "peak target 14": rule_target(14),
    "hold 2": rule_hold(2),
    "hold 4": rule_hold(4),
    "upper 7/8": rule_upper(0.875),
    "target 14 after sat.": rule_after_saturation(16),
    "level, margin 1.0": rule_level(8),
    "level, margin 1.125": rule_level(9),
    "level, margin 1.25": rule_level(10),
    "level, margin 1.375": rule_level(11),
    "level, margin 1.5": rule_level(12),
}
SWEEP_RULES = ["previous peak alone", "hold 2", "hold 4", "level, margin 1.125", "level, margin 1.25",
               "level, margin 1.375", "level, margin 1.5"]


# OUTPUT OF A RULE
def apply(sums, shift):
    """Rounded and saturated output data, (4, blocks, 64) each, and the saturated components."""
    s = shift[..., None]
    out = []
    saturated = np.zeros(shift.shape, dtype=np.int64)
    for part in ("re", "im"):
        rounded = ((2 * sums[part]) >> s) + 1 >> 1
        saturated += np.sum((rounded > 32767) | (rounded < -32768), axis=-1)
        out.append(np.clip(rounded, -32768, 32767))
    return out[0], out[1], saturated


def estimate(out_re, out_im, exp):
    """Fine output IFFT of every block, the 64 kept samples in ADC LSB, (4, blocks * 64)."""
    slot_re, slot_im = xf.bin_order_to_slots(out_re, out_im)
    t_re, t_im, t_exp = xf.inverse_int(slot_re, slot_im, exp, flip=True, fine=True)
    samples = np.empty(out_re.shape)
    samples[..., 0::2] = t_re[..., :32] * 2.0 ** t_exp[..., None]
    samples[..., 1::2] = t_im[..., :32] * 2.0 ** t_exp[..., None]
    return samples.reshape(out_re.shape[0], -1)


def scaled(sums, gain):
    """The same run with coefficients larger by gain, to move the level within its octave."""
    if gain == 1.0:
        return sums
    out = dict(sums)
    for part in ("re", "im"):
        out[part] = np.floor(sums[part] * gain).astype(np.int64)
    out["ref"] = sums["ref"] * gain
    return out


def evaluate(sums, rule):
    peak = np.maximum(magnitude(sums["re"]), magnitude(sums["im"])).max(axis=-1)
    shift = np.stack([rule(peak[p], sums["base"]) for p in range(4)])
    out_re, out_im, saturated = apply(sums, shift)
    est = estimate(out_re, out_im, sums["base"] + shift)
    kept = slice(SETTLE * 64, None)
    error = est[:, kept] - sums["ref"][:, kept]
    ceiling = 10 * np.log10(np.sum(sums["ref"][:, kept] ** 2, axis=1) / np.sum(error**2, axis=1))
    late = saturated[:, SETTLE:]
    return {"slots": int(late.sum()), "blocks": int(np.sum(late > 0)), "ceiling": ceiling,
            "exp": (int((sums["base"] + shift)[:, SETTLE:].min()), int((sums["base"] + shift)[:, SETTLE:].max()))}


def growth(sums):
    """Blocks whose peak grows by more than 1.5, 2, 3 and 4 times over the block before."""
    peak = np.maximum(np.abs(sums["re"]), np.abs(sums["im"])).max(axis=-1).astype(float)
    ratio = peak[:, SETTLE + 1 :] / peak[:, SETTLE:-1]
    return [int(np.sum(ratio > r)) for r in (1.5, 2.0, 3.0, 4.0)], float(ratio.max())


# RATE OF SATURATION
RATE_MARGINS = [None, 8, 9, 10, 11, 12]  # eighths of a bit, None for the previous peak alone
BLOCKS_PER_SECOND = {"5g": 400e6 / 64, "2g5": 200e6 / 64}
CHUNK = 16384
CHUNK_SETTLE = 64  # blocks of each chunk left out while the delay line and the level settle


def saturation_error(sums, pair, block, shift):
    """Overshoot of the peak over full scale and the rms error that saturation adds to the
    block's estimate, in ADC LSB."""
    out = []
    for part in ("re", "im"):
        rounded = ((2 * sums[part][pair, block]) >> shift) + 1 >> 1
        out.append(rounded)
    clipped = [np.clip(v, -32768, 32767) for v in out]
    overshoot = max(np.abs(v).max() for v in out) / 32768.0
    diff_re, diff_im = xf.bin_order_to_slots(out[0] - clipped[0], out[1] - clipped[1])
    t_re, t_im, t_exp = xf.inverse_int(diff_re, diff_im, sums["base"] + shift, flip=True, fine=True)
    samples = np.concatenate([t_re[:32], t_im[:32]]) * 2.0 ** t_exp
    return overshoot, float(np.sqrt(np.mean(samples**2)))


def rates(blocks, seed):
    """Saturated blocks over long DATA runs, the coefficients scaled by 2^(i/8) in turn by chunk."""
    print(f"Rates: DATA runs of {blocks} blocks per case in chunks of {CHUNK} with a fresh delay line, "
          f"the first {CHUNK_SETTLE} blocks of each chunk left out, coefficients scaled by 2^(i/8) in chunk i mod 8")
    for number, (name, rate) in enumerate([(n, r) for n in ("ref100m", "short10m") for r in ("5g", "2g5")]):
        counted = 0
        found = {margin: [] for margin in RATE_MARGINS}
        for chunk in range(blocks // CHUNK):
            base = run_sums(name, rate, "data", CHUNK, seed + 1000 * number + chunk, with_reference=False)
            sums = scaled(base, 2.0 ** ((chunk % 8) / 8))
            peak = np.maximum(magnitude(sums["re"]), magnitude(sums["im"])).max(axis=-1)
            counted += 4 * (CHUNK - CHUNK_SETTLE)
            for margin in RATE_MARGINS:
                for pair in range(4):
                    shift = rule_level(margin)(peak[pair], sums["base"])
                    for block in range(CHUNK_SETTLE, CHUNK):
                        if (((2 * int(peak[pair, block])) >> int(shift[block])) + 1) >> 1 > 32767:
                            found[margin].append(saturation_error(sums, pair, block, int(shift[block])))
        print(f"{name} {rate}: {counted} pair blocks, {BLOCKS_PER_SECOND[rate] / 1e6:.3f} M blocks per second per pair")
        for margin in RATE_MARGINS:
            label = "previous peak alone" if margin is None else f"level, margin {margin / 8:g}"
            events = found[margin]
            line = (f"  {label:22s} saturated blocks {len(events):4d}, {len(events) / counted:.2e} per pair block, "
                    f"{len(events) / counted * BLOCKS_PER_SECOND[rate]:.3g} per second per pair")
            if events:
                over = np.array([e[0] for e in events])
                error = np.array([e[1] for e in events])
                line += (f", overshoot {over.min():.3f} to {over.max():.3f}, added error {np.median(error):.2f} "
                         f"ADC LSB rms median, {error.max():.2f} largest")
            print(line, flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--blocks", type=int, default=16384)
    parser.add_argument("--sweep-blocks", type=int, default=4096)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--rates", type=int, default=0, help="blocks per case of the rate runs alone")
    args = parser.parse_args()
    if args.rates:
        print(f"Written by python3 dv/model/fbank_exp_study.py --rates {args.rates} --seed {args.seed}")
        rates(args.rates, args.seed)
        return
    cases = [(name, rate, kind) for kind in ("data", "train") for name in ("ref100m", "short10m")
             for rate in ("5g", "2g5")]
    print(f"Written by python3 dv/model/fbank_exp_study.py --blocks {args.blocks} --sweep-blocks {args.sweep_blocks} "
          f"--seed {args.seed}")
    print(f"{args.blocks} blocks per case and pair, seed {args.seed}, first {SETTLE} blocks left out")
    for number, (name, rate, kind) in enumerate(cases):
        sums = run_sums(name, rate, kind, args.blocks, args.seed + number)
        counts, largest = growth(sums)
        print(f"\n{name} {rate} {kind}: blocks of 4 pairs whose peak grew over the block before by more than "
              f"1.5x {counts[0]}, 2x {counts[1]}, 3x {counts[2]}, 4x {counts[3]}, largest {largest:.2f}x")
        for label, rule in RULES.items():
            result = evaluate(sums, rule)
            print(f"  {label:22s} saturated slots {result['slots']:3d} blocks {result['blocks']:3d}  "
                  f"exp {result['exp'][0]}..{result['exp'][1]}  "
                  f"ceiling {' '.join(f'{c:.1f}' for c in result['ceiling'])} dB")

    # The cost of a margin depends on where the level lies within its octave, so the DATA runs
    # are repeated with the coefficients scaled by 2^(i/8).
    print(f"\nLevel sweep: DATA runs of {args.sweep_blocks} blocks with gains 2^(i/8), i = 0..7. Ceiling "
          "against the previous peak alone, mean and lowest over gains and pairs, and saturated blocks")
    for number, (name, rate, kind) in enumerate(cases[:4]):
        base = run_sums(name, rate, kind, args.sweep_blocks, args.seed + 100 + number)
        table = {label: [] for label in SWEEP_RULES}
        for step in range(8):
            sums = scaled(base, 2.0 ** (step / 8))
            for label in SWEEP_RULES:
                table[label].append(evaluate(sums, RULES[label]))
        today = np.array([r["ceiling"] for r in table[SWEEP_RULES[0]]])
        print(f"{name} {rate}: ceiling {today.mean():.1f} dB mean, {today.min():.1f} lowest, with the previous peak alone")
        for label in SWEEP_RULES:
            ceiling = np.array([r["ceiling"] for r in table[label]])
            blocks = sum(r["blocks"] for r in table[label])
            print(f"  {label:22s} {np.mean(ceiling - today):+.2f} dB mean, {np.min(ceiling - today):+.2f} dB lowest, "
                  f"saturated blocks {blocks}")


if __name__ == "__main__":
    main()
