#!/usr/bin/env python3
"""A 17- or 18-bit output word from the filter bank into the output IFFT, on the bit-true model.

The bank's output shift keeps its rule, with both targets raised by the extra bits, so that a
margin of m bits over the level leaves m - 1 (17 bits) or m - 2 (18 bits) bits of the present
word's headroom. The output IFFT takes the wider word in one of three ways:

  A  its core is widened by the extra bits,
  B  its core keeps 19 bits and the merge result is rounded by the extra bits, with the
     exponent that much higher, so the fine output keeps fewer fraction bits,
  C  its core is widened by one bit less than the word, because an inverse job uses only half
     of the core's range today (a 16-bit spectrum gives merge results of at most 2^17 in a
     19-bit core).

For each word, arrangement and margin the script gives the estimate's ceiling as the canceller
resolution test measures it, the mean and lowest ceiling over the level's place in its octave,
the saturated blocks over the long DATA runs of fbank_exp_study.py --rates, the tone bursts of
tx_peak_study.py, and the largest component inside the core against its range.

  python3 dv/model/fbank_wide_study.py > dv/model/fbank_wide_study.txt
  python3 dv/model/fbank_wide_study.py --rates 524288 > dv/model/fbank_wide_rates.txt
  python3 dv/model/fbank_wide_study.py --area BASE WIDE > dv/model/fbank_wide_area.txt
  python3 dv/model/fbank_wide_study.py --fine-rates 524288 > dv/model/fbank_wide_fine_rates.txt

The third form turns the bits that an option adds, counted from rtl/xform, into area with the
per-cell figures of BASE, the cell report of the transform unit synthesized alone as make
pnr-xform does (build/pnr/xform/synth/cells.txt), and compares one more core bit with WIDE,
the same report for a copy of the RTL with CORE_W one bit wider.
"""

import argparse
import multiprocessing

import numpy as np

import abt_bank as bank
import abt_plant as plant
import abt_xform as xf
import chain_cases
import fbank_exp_study as exp_study
import tx_peak_study as burst

MARGINS = [10, 18, 26]  # eighths of a bit over the level
# Label, output word, core width, bits rounded off the merge result
ARRANGEMENTS = [
    ("16 today", 16, 19, 0),
    ("17 A", 17, 20, 0),
    ("17 B", 17, 19, 1),
    ("17 C", 17, 19, 0),
    ("18 A", 18, 21, 0),
    ("18 B", 18, 19, 2),
    ("18 C", 18, 20, 0),
    ("18 C1", 18, 19, 1),  # one bit into the spare bit, one rounded off the merge result
]
FINE_LIMIT = 32767  # the fine output stays a 16-bit stream


def margin_label(margin):
    return f"{margin / 8:g}"


def core_use(peaks, core_w):
    """Largest core component and the fine output's largest value, against their ranges."""
    limit = (1 << (core_w - 1)) - 1
    inside = max(int(np.max(peaks["core_in"])), int(np.max(peaks["core"])))
    return inside, inside / limit, int(np.max(peaks["out"]))


# SHIFT RULE, VECTORIZED
def level_track(peak, lsb):
    """Width of the previous block and the level that each block's shift sees, from the model's
    own OutputShift state, for a run with one sum LSB exponent."""
    state = bank.OutputShift()
    width = np.zeros(peak.size, dtype=np.int64)
    level = np.full(peak.size, -1, dtype=np.int64)  # -1 while the level is not set
    for m in range(peak.size):
        width[m] = -1 if state.width is None else state.width
        level[m] = -1 if state.level is None else state.level
        state.push(int(peak[m]), lsb)
    return width, level


def shifts(width, level, lsb, out_w, margin):
    """The rule of OutputShift.next for every block at once."""
    target = bank.PEAK_TARGET + out_w - bank.OUT_W
    wanted = width - target
    from_level = ((level + (margin << bank.LEVEL_AVG)) >> (bank.LEVEL_FRAC + bank.LEVEL_AVG)) - lsb - target + 1
    wanted = np.where(level >= 0, np.maximum(wanted, from_level), wanted)
    return np.where(width < 0, bank.RESET_SHIFT, np.clip(wanted, 0, bank.MAX_SHIFT))


def check_shifts(peak, lsb):
    """The vectorized rule against OutputShift itself on one pair's run."""
    width, level = level_track(peak, lsb)
    for out_w in (16, 17, 18):
        for margin in MARGINS:
            state = bank.OutputShift(margin, out_w)
            expected = np.zeros(peak.size, dtype=np.int64)
            for m in range(peak.size):
                expected[m] = state.next(lsb)
                state.push(int(peak[m]), lsb)
            assert np.array_equal(expected, shifts(width, level, lsb, out_w, margin)), (out_w, margin)


# OUTPUT AND ESTIMATE OF A RUN
def rounded(sums, shift):
    s = shift[..., None]
    return [((2 * sums[part]) >> s) + 1 >> 1 for part in ("re", "im")]


def estimate(sums, shift, out_w, drop, peaks=None):
    """Saturated output words, then the fine output IFFT, (4, blocks * 64) in ADC LSB."""
    limit = 1 << (out_w - 1)
    out_re, out_im = [np.clip(v, -limit, limit - 1) for v in rounded(sums, shift)]
    slot_re, slot_im = xf.bin_order_to_slots(out_re, out_im)
    t_re, t_im, t_exp = xf.inverse_int(slot_re, slot_im, sums["base"] + shift, flip=True, fine=True, core_drop=drop,
                                       peaks=peaks)
    samples = np.empty(out_re.shape, dtype=float)
    samples[..., 0::2] = t_re[..., :32] * 2.0 ** t_exp[..., None]
    samples[..., 1::2] = t_im[..., :32] * 2.0 ** t_exp[..., None]
    return samples.reshape(out_re.shape[0], -1)


def saturated_blocks(sums, peak, shift, out_w):
    """Saturated blocks, and each block's rounded peak over the full scale of the word."""
    top = ((2 * peak) >> shift) + 1 >> 1
    return top > (1 << (out_w - 1)) - 1, top / float(1 << (out_w - 1))


# RESOLUTION TEST
def resolution():
    print("Ceiling as the canceller resolution test measures it (ref100m, 24 blocks, seed 34, 12 left out), "
          "per pair, and the estimate's LSB in ADC LSB")
    for label, out_w, core_w, drop in ARRANGEMENTS:
        for margin in MARGINS:
            line = f"  {label:8s} margin {margin_label(margin):4s}"
            for rate in ("5g", "2g5"):
                est, ref, lsb = chain_cases.run("ref100m", rate, out_w=out_w, margin=margin, core_drop=drop)
                error = est - ref
                ceiling = 10 * np.log10(np.sum(ref**2, axis=1) / np.sum(error**2, axis=1))
                line += f" | {rate} {' '.join(f'{c:.1f}' for c in ceiling)} dB, lsb {lsb:g}"
            print(line, flush=True)


# LEVEL SWEEP
def sweep(blocks, seed):
    print(f"\nLevel sweep: DATA runs of {blocks} blocks with the coefficients scaled by 2^(i/8), i = 0..7, as in "
          "fbank_exp_study.py. Ceiling against the 16-bit word at margin 1.25, mean and lowest over gains and "
          "pairs, saturated blocks, largest core component over its range, largest fine output")
    cases = [(name, rate) for name in ("ref100m", "short10m") for rate in ("5g", "2g5")]
    for number, (name, rate) in enumerate(cases):
        base = exp_study.run_sums(name, rate, "data", blocks, seed + 100 + number)
        table = {}
        for step in range(8):
            sums = exp_study.scaled(base, 2.0 ** (step / 8))
            peak = np.maximum(exp_study.magnitude(sums["re"]), exp_study.magnitude(sums["im"])).max(axis=-1)
            tracks = [level_track(peak[p], sums["base"]) for p in range(4)]
            if step == 0 and number == 0:
                check_shifts(peak[0], sums["base"])
            for label, out_w, core_w, drop in ARRANGEMENTS:
                for margin in MARGINS:
                    shift = np.stack([shifts(*tracks[p], sums["base"], out_w, margin) for p in range(4)])
                    peaks = {}
                    est = estimate(sums, shift, out_w, drop, peaks)
                    kept = slice(exp_study.SETTLE * 64, None)
                    error = est[:, kept] - sums["ref"][:, kept]
                    ceiling = 10 * np.log10(np.sum(sums["ref"][:, kept] ** 2, axis=1) / np.sum(error**2, axis=1))
                    saturated, _ = saturated_blocks(sums, peak, shift, out_w)
                    inside, share, out = core_use({key: value[:, exp_study.SETTLE:] for key, value in peaks.items()},
                                                  core_w)
                    entry = table.setdefault((label, margin), {"ceiling": [], "sat": 0, "share": 0.0, "out": 0})
                    entry["ceiling"].append(ceiling)
                    entry["sat"] += int(saturated[:, exp_study.SETTLE:].sum())
                    entry["share"] = max(entry["share"], share)
                    entry["out"] = max(entry["out"], out)
        today = np.array(table[("16 today", 10)]["ceiling"])
        print(f"{name} {rate}: 16-bit word at margin 1.25 {today.mean():.1f} dB mean, {today.min():.1f} lowest")
        for label, out_w, core_w, drop in ARRANGEMENTS:
            for margin in MARGINS:
                entry = table[(label, margin)]
                ceiling = np.array(entry["ceiling"])
                print(f"  {label:8s} margin {margin_label(margin):4s} {np.mean(ceiling - today):+.2f} dB mean, "
                      f"{np.min(ceiling - today):+.2f} lowest ({ceiling.min():.1f} dB), saturated blocks "
                      f"{entry['sat']}, core {entry['share']:.2f}, fine {entry['out']}", flush=True)


# TONE BURSTS
def bursts(rate, seed=1):
    """tx_peak_study.py's 64 block phases of the burst, the same draws, for every word, arrangement
    and margin."""
    channel = plant.Channel("ref100m", rate)
    taps, active = burst.channel_taps(channel)
    coef = burst.post_cursors(channel)
    bins = burst.tone_bins(taps)
    rng = np.random.default_rng(seed)
    codes = [burst.burst_codes(coef, bins, burst.LEAD_BLOCKS * burst.BLOCK + phase, rng)
             for phase in range(burst.BLOCK)]
    lines = [f"ref100m {rate} tone bursts (bins {bins}), 64 block phases: phases with a saturated slot, "
             "saturated slots, largest estimate error rms (ADC LSB), largest core component over its range, "
             "largest fine output"]
    for label, out_w, core_w, drop in ARRANGEMENTS:
        for margin in MARGINS:
            phases, slots, worst, share, out = 0, 0, 0.0, 0.0, 0
            for dac in codes:
                peaks = {}
                _, saturated, error_rms = burst.block_figures(taps, active, dac, burst.LEAD_BLOCKS - 4, out_w, margin,
                                                             drop, peaks)
                phases += int(saturated.sum() > 0)
                slots += int(saturated.sum())
                worst = max(worst, float(error_rms.max()))
                inside, used, fine = core_use(peaks, core_w)
                share, out = max(share, used), max(out, fine)
            lines.append(f"  {label:8s} margin {margin_label(margin):4s} saturated phases {phases:2d}, slots {slots:4d}, "
                         f"error rms {worst:7.2f}, core {share:.2f}, fine {out}")
    return "\n".join(lines)


def burst_scales(seed=1):
    """The tone bursts of the built word and margin, and of the 16-bit word at 1.25 bits, on both
    channels and rates, with the coefficients scaled by 2^(i/8) so that the level takes every place
    in its octave."""
    print("Tone bursts, 64 block phases per case, coefficients scaled by 2^(i/8): phases with a saturated "
          "slot, saturated slots, largest output over the largest unsaturated value")
    for name in ("ref100m", "short10m"):
        for rate in ("5g", "2g5"):
            channel = plant.Channel(name, rate)
            taps, active = burst.channel_taps(channel)
            coef = burst.post_cursors(channel)
            bins = burst.tone_bins(taps)
            rng = np.random.default_rng(seed)
            codes = [burst.burst_codes(coef, bins, burst.LEAD_BLOCKS * burst.BLOCK + phase, rng)
                     for phase in range(burst.BLOCK)]
            for out_w, margin in ((16, 10), (bank.OUT_W, bank.LEVEL_MARGIN)):
                for step in range(8):
                    phases, slots, shares = 0, 0, []
                    for dac in codes:
                        _, saturated, _ = burst.block_figures(taps * 2 ** (step / 8), active, dac,
                                                              burst.LEAD_BLOCKS - 4, out_w, margin,
                                                              out_share=shares)
                        phases += int(saturated.sum() > 0)
                        slots += int(saturated.sum())
                    print(f"  {name} {rate} bins {bins}, {out_w}-bit word, margin {margin_label(margin)}, "
                          f"scale 2^({step}/8): phases {phases:2d}, slots {slots:4d}, largest {max(shares):.3f}",
                          flush=True)


def fine_output(blocks=400):
    """Largest fine output and core word of the built word in the resolution case over more blocks,
    with the shift from the level rule and from the previous peak alone."""
    print(f"Resolution case of {blocks} blocks, {bank.OUT_W}-bit word: largest fine output (of 32767) and largest "
          "core word, with the level at its margin and with the previous peak alone")
    for name, rate in (("ref100m", "5g"), ("ref100m", "2g5"), ("short10m", "5g"), ("short10m", "2g5")):
        for label, margin in (("level", bank.LEVEL_MARGIN), ("previous peak alone", None)):
            peaks = {}
            chain_cases.run(name, rate, blocks=blocks, margin=margin, peaks=peaks)
            inside = max(int(np.max(peaks["core_in"])), int(np.max(peaks["core"])))
            print(f"  {name} {rate} {label:20s} fine {int(np.max(peaks['out']))}, core {inside}", flush=True)


# WORST MERGE RESULT
def merge_bound():
    """Largest merge result component over all corner inputs of a period, per word."""
    print("\nLargest merge result component (core input) for any pair of bins at the corners of the word, "
          "and the core's range")
    corners = np.array([(r, i) for r in (0, 1) for i in (0, 1)])
    for out_w in (16, 17, 18):
        low, high = -(1 << (out_w - 1)), (1 << (out_w - 1)) - 1
        values = np.array([low, high])
        largest, inside = 0, 0
        for a_re, a_im in corners:
            for b_re, b_im in corners:
                re = np.zeros(64, dtype=np.int64)
                im = np.zeros(64, dtype=np.int64)
                re[0::2], im[0::2] = values[a_re], values[a_im]
                re[1::2], im[1::2] = values[b_re], values[b_im]
                for flip in (False, True):
                    peaks = {}
                    xf.inverse_int(re, im, 0, flip=flip, fine=True, peaks=peaks)
                    largest = max(largest, int(peaks["core_in"]))
                    inside = max(inside, int(peaks["core"]))
        print(f"  {out_w}-bit word: core input {largest}, inside the core {inside}, 19-bit core range "
              f"{(1 << 18) - 1}, 20-bit {(1 << 19) - 1}")


# RATES
def rate_case(args):
    """One case of the long runs: saturated blocks and headroom per word and margin, and the core
    and fine output per word and merge rounding at the smallest margin."""
    number, name, rate, blocks, seed = args
    counted = 0
    found = {(w, m): [] for w in (16, 17, 18) for m in MARGINS}
    closest = {(w, m): 0.0 for w in (16, 17, 18) for m in MARGINS}
    core = {(w, d): (0.0, 0) for w, d in ((17, 0), (18, 0))}
    for chunk in range(blocks // exp_study.CHUNK):
        base = exp_study.run_sums(name, rate, "data", exp_study.CHUNK, seed + 1000 * number + chunk,
                                  with_reference=False)
        sums = exp_study.scaled(base, 2.0 ** ((chunk % 8) / 8))
        peak = np.maximum(exp_study.magnitude(sums["re"]), exp_study.magnitude(sums["im"])).max(axis=-1)
        tracks = [level_track(peak[p], sums["base"]) for p in range(4)]
        kept = slice(exp_study.CHUNK_SETTLE, None)
        counted += 4 * (exp_study.CHUNK - exp_study.CHUNK_SETTLE)
        for out_w in (16, 17, 18):
            for margin in MARGINS:
                shift = np.stack([shifts(*tracks[p], sums["base"], out_w, margin) for p in range(4)])
                saturated, share = saturated_blocks(sums, peak, shift, out_w)
                closest[(out_w, margin)] = max(closest[(out_w, margin)], float(share[:, kept].max()))
                for pair, block in zip(*np.nonzero(saturated[:, kept])):
                    block += exp_study.CHUNK_SETTLE
                    found[(out_w, margin)].append(added_error(sums, pair, block, int(shift[pair, block]), out_w))
                if margin == MARGINS[0] and (out_w, 0) in core:
                    peaks = {}
                    estimate({"re": sums["re"][:, kept], "im": sums["im"][:, kept], "base": sums["base"]},
                             shift[:, kept], out_w, 0, peaks)
                    inside = max(int(np.max(peaks["core_in"])), int(np.max(peaks["core"])))
                    out = int(np.max(peaks["out"]))
                    core[(out_w, 0)] = (max(core[(out_w, 0)][0], inside), max(core[(out_w, 0)][1], out))
    return number, name, rate, counted, found, closest, core


def added_error(sums, pair, block, shift, out_w):
    """Overshoot over the word's full scale and the rms error that the saturation adds to the
    block's estimate, in ADC LSB."""
    limit = 1 << (out_w - 1)
    out = [((2 * sums[part][pair, block]) >> shift) + 1 >> 1 for part in ("re", "im")]
    clipped = [np.clip(v, -limit, limit - 1) for v in out]
    overshoot = max(np.abs(v).max() for v in out) / float(limit)
    diff_re, diff_im = xf.bin_order_to_slots(out[0] - clipped[0], out[1] - clipped[1])
    t_re, t_im, t_exp = xf.inverse_int(diff_re, diff_im, sums["base"] + shift, flip=True, fine=True)
    samples = np.concatenate([t_re[:32], t_im[:32]]) * 2.0 ** t_exp
    return overshoot, float(np.sqrt(np.mean(samples**2)))


def rates(blocks, seed, workers):
    print(f"Rates: the DATA runs of fbank_exp_study.py --rates {blocks} --seed {seed} (chunks of {exp_study.CHUNK}, "
          f"the first {exp_study.CHUNK_SETTLE} blocks of each left out, coefficients scaled by 2^(i/8) in chunk i "
          "mod 8), the same sums for every word and margin. Closest is the largest rounded block peak over the "
          "word's full scale. Core is the largest core component and fine the largest fine output at margin 1.25 "
          "with no merge rounding")
    cases = [(number, name, rate, blocks, seed) for number, (name, rate) in
             enumerate([(n, r) for n in ("ref100m", "short10m") for r in ("5g", "2g5")])]
    with multiprocessing.Pool(workers) as pool:
        results = sorted(pool.map(rate_case, cases))
    total = {key: 0 for key in results[0][4]}
    pair_blocks = {"5g": 0, "2g5": 0}
    for number, name, rate, counted, found, closest, core in results:
        pair_blocks[rate] += counted
        print(f"{name} {rate}: {counted} pair blocks")
        for (out_w, margin), events in found.items():
            total[(out_w, margin)] += len(events)
            line = (f"  {out_w}-bit word, margin {margin_label(margin):4s} saturated blocks {len(events):3d}, "
                    f"{len(events) / counted:.2e} per pair block, "
                    f"{len(events) / counted * exp_study.BLOCKS_PER_SECOND[rate]:.3g} per second per pair, "
                    f"closest {closest[(out_w, margin)]:.3f}")
            if events:
                over = np.array([e[0] for e in events])
                error = np.array([e[1] for e in events])
                line += (f", overshoot {over.min():.3f} to {over.max():.3f}, added error {np.median(error):.2f} ADC LSB "
                         f"rms median, {error.max():.2f} largest")
            print(line)
        for (out_w, drop), (inside, out) in core.items():
            print(f"  {out_w}-bit word, no merge rounding: core {inside}, fine {out}")
    counted = sum(pair_blocks.values())
    print(f"All cases, {counted} pair blocks: saturated blocks and the rate at 5G "
          f"({exp_study.BLOCKS_PER_SECOND['5g'] / 1e6:.3f} M blocks a second per pair)")
    for (out_w, margin), events in total.items():
        rate = events / counted
        bound = "" if events else f" (one block would be {1 / counted:.1e}, {exp_study.BLOCKS_PER_SECOND['5g'] / counted:.2g} a second)"
        print(f"  {out_w}-bit word, margin {margin_label(margin):4s} {events:3d} blocks, {rate:.2e} per pair block, "
              f"{rate * exp_study.BLOCKS_PER_SECOND['5g']:.3g} per second per pair at 5G{bound}")


# FINE OUTPUT RATES
SAMPLES_PER_SECOND = 400e6  # fine samples a second per pair at 5G
FINE_LEVELS = (0.5, 0.75)  # of the fine output's full scale


def fine_case(args):
    """One case of the long runs with the built word and margin: the fine output's largest value,
    its saturated samples among the 64 that each block adds to the canceller sum and among all 128,
    and the kept samples above each of FINE_LEVELS, for the settled blocks and for the first blocks
    of each chunk."""
    number, name, rate, kind, blocks, seed = args
    parts = {part: {"blocks": 0, "largest": 0, "largest kept": 0, "saturated": 0, "saturated all": 0,
                    "saturated blocks": 0, "above": [0] * len(FINE_LEVELS), "word": 0}
             for part in ("settled", "start")}
    for chunk in range(blocks // exp_study.CHUNK):
        base = exp_study.run_sums(name, rate, kind, exp_study.CHUNK, seed + 1000 * number + chunk,
                                  with_reference=False)
        sums = exp_study.scaled(base, 2.0 ** ((chunk % 8) / 8))
        peak = np.maximum(exp_study.magnitude(sums["re"]), exp_study.magnitude(sums["im"])).max(axis=-1)
        shift = np.stack([shifts(*level_track(peak[p], sums["base"]), sums["base"], bank.OUT_W, bank.LEVEL_MARGIN)
                          for p in range(4)])
        saturated, _ = saturated_blocks(sums, peak, shift, bank.OUT_W)

        peaks, flags = {}, {}
        limit = 1 << (bank.OUT_W - 1)
        out_re, out_im = [np.clip(v, -limit, limit - 1) for v in rounded(sums, shift)]
        slot_re, slot_im = xf.bin_order_to_slots(out_re, out_im)
        t_re, t_im, _ = xf.inverse_int(slot_re, slot_im, sums["base"] + shift, flip=True, fine=True, peaks=peaks,
                                       clipped=flags)
        clipped_re, clipped_im = flags["re"], flags["im"]
        clipped = np.concatenate([clipped_re[..., :32], clipped_im[..., :32]], axis=-1)
        values = np.abs(np.concatenate([t_re[..., :32], t_im[..., :32]], axis=-1))
        for part, blocks_of in (("settled", slice(exp_study.CHUNK_SETTLE, None)),
                                ("start", slice(0, exp_study.CHUNK_SETTLE))):
            figures = parts[part]
            figures["word"] += int(saturated[:, blocks_of].sum())
            figures["blocks"] += clipped[:, blocks_of].shape[0] * clipped[:, blocks_of].shape[1]
            figures["largest"] = max(figures["largest"], int(np.max(peaks["out"][:, blocks_of])))
            figures["largest kept"] = max(figures["largest kept"], int(values[:, blocks_of].max()))
            figures["saturated"] += int(clipped[:, blocks_of].sum())
            figures["saturated all"] += int(clipped_re[:, blocks_of].sum() + clipped_im[:, blocks_of].sum())
            figures["saturated blocks"] += int(clipped[:, blocks_of].any(axis=-1).sum())
            for index, level in enumerate(FINE_LEVELS):
                figures["above"][index] += int((values[:, blocks_of] > level * FINE_LIMIT).sum())
    return number, name, rate, kind, parts


def fine_rates(blocks, seed, workers):
    print(f"Fine output over the long runs of --rates {blocks} --seed {seed} (chunks of {exp_study.CHUNK}, each "
          f"with a fresh delay line and the shift of reset, its first {exp_study.CHUNK_SETTLE} blocks given apart as "
          f"start and the rest as settled, coefficients scaled by 2^(i/8) in chunk i mod 8), "
          f"{bank.OUT_W}-bit word at margin {margin_label(bank.LEVEL_MARGIN)} into the 20-bit core, with DATA codes "
          f"and with PAM2 codes of +-{exp_study.TRAIN_CODE} DAC LSB drawn from the same seeds. Kept samples are the "
          "64 of each block that reach the canceller sum, all samples the 128 points of the output IFFT. "
          f"Bounds are 95 % upper bounds (3 / samples) where no kept sample saturates, rates per second at 5G "
          f"({SAMPLES_PER_SECOND / 1e6:.0f} M samples a second per pair)")
    names = [(n, r) for n in ("ref100m", "short10m") for r in ("5g", "2g5")]
    cases = [(number, name, rate, kind, blocks, seed) for kind in ("data", "train")
             for number, (name, rate) in enumerate(names)]
    with multiprocessing.Pool(workers) as pool:
        results = pool.map(fine_case, cases)
    totals = {}
    for number, name, rate, kind, parts in results:
        for part, figures in parts.items():
            print(f"{name} {rate} {'DATA' if kind == 'data' else 'PAM2'} {part}: {figures['blocks']} pair blocks, "
                  f"largest fine output {figures['largest kept']} kept, {figures['largest']} of all, saturated kept "
                  f"samples {figures['saturated']} in {figures['saturated blocks']} blocks, of all "
                  f"{figures['saturated all']}, kept samples above "
                  + ", ".join(f"{level:g} of full scale {count}" for level, count in zip(FINE_LEVELS, figures["above"]))
                  + f", saturated output words {figures['word']}", flush=True)
            total = totals.setdefault((kind, part), {key: 0 for key in ("blocks", "largest", "largest kept",
                                                                        "saturated", "saturated all", "word")})
            for key in total:
                total[key] = max(total[key], figures[key]) if key.startswith("largest") else total[key] + figures[key]
    for (kind, part), total in totals.items():
        samples = 64 * total["blocks"]
        rate = total["saturated"] / samples
        line = (f"All {'DATA' if kind == 'data' else 'PAM2'} cases, {part}, {samples} kept samples: largest fine "
                f"output {total['largest kept']} kept, {total['largest']} of all ({total['largest'] / FINE_LIMIT:.3f} "
                f"of full scale), saturated kept samples {total['saturated']} ({total['saturated all']} of all), "
                f"{rate:.2e} per sample, {rate * SAMPLES_PER_SECOND:.3g} a second per pair at 5G")
        if total["saturated"] == 0:
            bound = 3 / samples
            line += f", bound {bound:.1e} per sample, {bound * SAMPLES_PER_SECOND:.3g} a second per pair at 5G"
        print(line + f", saturated output words {total['word']}")


# AREA
# Bits per path that grow with one more core bit, counted from rtl/xform. Registers: the six
# butterfly delay lines (63 words), the butterfly outputs (6), the two W8 rotations (hold and
# output), the general twiddle (a, b, a + b, three products, output), the pairing buffer (33
# words) and the merge and split registers (first element, sums and differences and their
# copies, rotated difference, products, second result, core word), two components each.
CORE_BIT = {
    "registers": 2 * 63 + 2 * 6 + 2 * 4 + 8 + 2 * 33 + 18,
    "adder bits": 6 * 4 + 2 * 16 + 5 + 14,  # butterflies, W8 pre-adders and shift-add, twiddle, merge
    "product bits": 5 * 16,  # one more operand bit on 3 twiddle and 2 merge multipliers, 16-bit twiddles
    "mux bits": 6 * 4,  # butterfly line and output selects
}
# Per pair and extra word bit: the bank's output register, rounding and saturation, and the
# output IFFT path's input register and input select
STREAM_BIT = {"registers": 4, "adder bits": 4, "product bits": 0, "mux bits": 2}
# Per path: the merge result rounded before the core, two components
MERGE_ROUND = {"registers": 0, "adder bits": 2 * 19, "product bits": 0, "mux bits": 0}
AREA_OPTIONS = [
    # label, output paths with a wider core and by how many bits, merge rounding, extra word bits
    ("17 A, output paths", 4, 1, False, 1),
    ("17 A, every path", 14, 1, False, 1),
    ("17 B", 0, 0, True, 1),
    ("17 C", 0, 0, False, 1),
    ("18 A, output paths", 4, 2, False, 2),
    ("18 A, every path", 14, 2, False, 2),
    ("18 B", 0, 0, True, 2),
    ("18 C", 4, 1, False, 2),
    ("18 C1", 0, 0, True, 2),
]


def cell_report(path):
    """Cell count and area per cell type, and the total area, from a synthesis cell report."""
    cells, total = {}, None
    for line in open(path):
        words = line.split()
        if len(words) == 3 and words[2] == "cells":
            total = float(words[1])
        elif len(words) == 3 and words[2].endswith("_ASAP7_75t_R"):
            cells[words[2]] = (int(words[0]), float(words[1]))
    if total is None:
        raise SystemExit(f"{path}: no total area line")
    return cells, total


def area(base_report, wide_report):
    cells, total = cell_report(base_report)
    unit = {}
    for kind, cell in (("registers", "DFFHQNx1"), ("adder bits", "FAx1"), ("mux bits", "AO22x1"), ("and", "AND2x2")):
        count, cell_area = cells[f"{cell}_ASAP7_75t_R"]
        unit[kind] = cell_area / count
    unit["product bits"] = unit["and"] + unit["adder bits"]
    print(f"Per-cell figures from {base_report} (unit area {total:.0f} um^2): register bit (DFFHQNx1) "
          f"{unit['registers']:.4f}, adder bit (FAx1) {unit['adder bits']:.4f}, product bit (AND2x2 and FAx1) "
          f"{unit['product bits']:.4f}, mux bit (AO22x1) {unit['mux bits']:.4f} um^2")

    def cost(counts):
        return sum(counts[kind] * unit[kind] for kind in ("registers", "adder bits", "product bits", "mux bits"))

    print("Counted per path and core bit: " + ", ".join(f"{value} {kind}" for kind, value in CORE_BIT.items())
          + f", {cost(CORE_BIT):.1f} um^2")
    _, wide = cell_report(wide_report)
    print(f"Synthesized, every path one core bit wider ({wide_report}): {wide:.0f} um^2, {wide - total:+.0f} um^2 "
          f"on the unit, {(wide - total) / 14:.1f} um^2 per path")
    print("Counted per pair and word bit: " + ", ".join(f"{value} {kind}" for kind, value in STREAM_BIT.items())
          + f", {cost(STREAM_BIT):.1f} um^2; merge rounding per path {cost(MERGE_ROUND):.1f} um^2")
    for label, paths, core_bits, merge_round, word_bits in AREA_OPTIONS:
        counted = paths * core_bits * cost(CORE_BIT) + 4 * word_bits * cost(STREAM_BIT)
        counted += 4 * cost(MERGE_ROUND) if merge_round else 0
        synthesized = paths * core_bits * (wide - total) / 14 + counted - paths * core_bits * cost(CORE_BIT)
        print(f"  {label:20s} counted {counted:7.1f} um^2, with the synthesized core bit {synthesized:7.1f} um^2")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sweep-blocks", type=int, default=4096)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--rates", type=int, default=0, help="blocks per case of the rate runs alone")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--burst-scales", action="store_true", help="the tone bursts over the level's octave")
    parser.add_argument("--fine", action="store_true", help="the fine output with and without the level")
    parser.add_argument("--fine-rates", type=int, default=0,
                        help="blocks per case of the fine output's long runs, DATA and PAM2")
    parser.add_argument("--area", nargs=2, metavar=("BASE", "WIDE"),
                        help="cell reports of the transform unit as it is and with every core one bit wider")
    args = parser.parse_args()
    if args.fine:
        print("Written by python3 dv/model/fbank_wide_study.py --fine")
        fine_output()
        return
    if args.fine_rates:
        print(f"Written by python3 dv/model/fbank_wide_study.py --fine-rates {args.fine_rates} --seed {args.seed}")
        fine_rates(args.fine_rates, args.seed, args.workers)
        return
    if args.burst_scales:
        print("Written by python3 dv/model/fbank_wide_study.py --burst-scales")
        burst_scales()
        return
    if args.area:
        print(f"Written by python3 dv/model/fbank_wide_study.py --area {args.area[0]} {args.area[1]}")
        area(*args.area)
        return
    if args.rates:
        print(f"Written by python3 dv/model/fbank_wide_study.py --rates {args.rates} --seed {args.seed}")
        rates(args.rates, args.seed, args.workers)
        return
    print(f"Written by python3 dv/model/fbank_wide_study.py --sweep-blocks {args.sweep_blocks} --seed {args.seed}")
    print("Arrangements: " + ", ".join(f"{label} (core {core_w} bits, merge rounded by {drop})"
                                        for label, _, core_w, drop in ARRANGEMENTS))
    resolution()
    merge_bound()
    with multiprocessing.Pool(max(1, args.workers - 1)) as pool:
        tones = pool.map_async(bursts, ["5g", "2g5"])
        sweep(args.sweep_blocks, args.seed)
        print()
        print("\n".join(tones.get()))


if __name__ == "__main__":
    main()
