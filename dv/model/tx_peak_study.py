#!/usr/bin/env python3
"""Sudden growth of the echo estimate's spectrum peak from a burst of PCS levels in DATA.

Each pair holds its DAC codes near zero for three blocks and then sends two blocks of a tone
at the bin where the first echo partition of its own response is largest. The levels of the
burst are chosen symbol by symbol through the pair's precoder, so that the DAC code comes as
close to the target as a PAM16 level allows, and random levels stand on either side. The canceller holds the channel's own echo and NEXT taps, as the
canceller resolution test loads them. For every phase of the burst against the block grid
the study gives the largest growth of the estimate's spectrum peak from one block to the
next, the output slots that the bit-true filter bank saturates and the error that this
leaves in the estimate.

python3 dv/model/tx_peak_study.py [--channel ref100m] [--rate 5g] [--json]
python3 dv/model/tx_peak_study.py --dac FILE [--json]   (DAC codes of a run, four columns)
"""

import argparse
import json
import pathlib
import sys

import numpy as np

import abt_bank
import abt_plant
import abt_thp
import abt_xform as xf

BLOCK = 64
THP_TAPS = abt_thp.THP_TAPS
AMPLITUDE = 448  # DAC LSB, so that every code of the tone stays 32 LSB inside the wrap
QUIET_BLOCKS = 3
TONE_BLOCKS = 2
BURST_BLOCKS = QUIET_BLOCKS + TONE_BLOCKS
LEAD_BLOCKS = 24  # random blocks ahead of the burst, past the 8 echo partitions
TAIL_BLOCKS = 10


def channel_taps(channel):
    """Time-domain taps [pair][partition][64] of the active partitions at 5G."""
    span = channel.echo.shape[1]
    taps = np.zeros((abt_bank.NUM_PAIRS, abt_bank.PARTS, BLOCK))
    active = abt_bank.active_set(channel.rate, abt_bank.ECHO_PARTS if span >= 512 else 8)
    for pair in range(abt_bank.NUM_PAIRS):
        others = [s for s in range(abt_bank.NUM_PAIRS) if s != pair]
        for part in range(abt_bank.PARTS):
            if not active[part]:
                continue
            delay = abt_bank.part_delay(part)
            if part < abt_bank.NEXT_BASE:
                source = channel.echo[pair]
            else:
                source = channel.next[pair, others.index(abt_bank.part_source(pair, part))]
            piece = source[BLOCK * delay : BLOCK * (delay + 1)]
            taps[pair, part, : piece.size] = piece
    return taps, active


def post_cursors(channel):
    """Precoder taps s3.10 from the through response, as the testbench writes them."""
    taps = np.zeros((abt_bank.NUM_PAIRS, THP_TAPS), dtype=np.int64)
    for pair in range(abt_bank.NUM_PAIRS):
        il = channel.il[pair]
        main = int(np.argmax(np.abs(il)))
        ratio = np.zeros(THP_TAPS)
        stop = min(il.size, main + THP_TAPS + 1)
        ratio[: stop - main - 1] = il[main + 1 : stop] / il[main]
        taps[pair] = np.clip(np.floor(ratio * 1024.0 + 0.5), -8192, 8191).astype(np.int64)
    return taps


def tone_bins(taps):
    """Bin of each pair where the spectrum of its first echo partition is largest."""
    spectrum = np.abs(np.fft.rfft(np.concatenate([taps[:, 0], np.zeros_like(taps[:, 0])], axis=1), axis=1))
    return [int(np.argmax(row[1:BLOCK])) + 1 for row in spectrum]


def burst_codes(coef, bins, lead, rng):
    """DAC codes of random levels, the burst after lead symbols, and random levels again."""
    total = lead + (BURST_BLOCKS + TAIL_BLOCKS) * BLOCK
    dac = np.zeros((abt_bank.NUM_PAIRS, total), dtype=np.int64)
    levels = abt_thp.level_of_code(np.arange(16)) * 32
    for pair in range(abt_bank.NUM_PAIRS):
        pre = abt_thp.Precoder(coef[pair])
        for n in range(total):
            t = n - lead
            if 0 <= t < BURST_BLOCKS * BLOCK:
                tone = t - QUIET_BLOCKS * BLOCK
                target = AMPLITUDE * np.cos(2 * np.pi * bins[pair] * tone / (2 * BLOCK)) if tone >= 0 else 0.0
                codes = abt_thp.wrap(levels - pre.feedback(), abt_thp.DAC_W)
                level = abt_thp.level_of_code(int(np.argmin(np.abs(codes - target))))
            else:
                level = abt_thp.level_of_code(int(rng.integers(16)))
            dac[pair, n] = pre.step(level)
    return dac


def block_figures(taps, active, dac, first, out_w=abt_bank.OUT_W, margin=abt_bank.LEVEL_MARGIN, core_drop=0,
                  core_peaks=None, out_share=None):
    """Per block from block index first on: exact spectrum peak of each pair's estimate sum,
    saturated output components of the bit-true bank and the rms error of its estimate.

    out_w and margin go to the bank, core_drop and core_peaks to the output IFFT, for a wider
    output word (dv/model/fbank_wide_study.py). out_share, a list, takes the largest output
    component of each block from first on over the largest unsaturated value."""
    blocks = dac.shape[1] // BLOCK
    dac = dac[:, : blocks * BLOCK]
    model = abt_bank.Bank(out_w, margin)
    abt_bank.load_taps(model, taps)
    coef = (model.coef_re + 1j * model.coef_im) / 2**abt_bank.COEF_FRAC
    padded = np.concatenate([np.zeros((abt_bank.NUM_PAIRS, BLOCK)), dac], axis=1)
    spectra = np.array([np.fft.rfft(padded[:, m * BLOCK : (m + 2) * BLOCK], axis=1) for m in range(blocks)])
    peaks = np.zeros((blocks, abt_bank.NUM_PAIRS))
    for m in range(blocks):
        for pair in range(abt_bank.NUM_PAIRS):
            total = np.zeros(BLOCK, dtype=complex)
            for part in range(abt_bank.PARTS):
                if not active[part]:
                    continue
                source = abt_bank.part_source(pair, part)
                delay = abt_bank.part_delay(part)
                if m - delay < 0:
                    continue
                x = spectra[m - delay, source]
                w = coef[pair, part]
                slots = w[1:] * x[1:BLOCK]
                total[1:] += slots
                total[0] += w[0].real * x[0].real + 1j * w[0].imag * x[BLOCK].real
            peaks[m, pair] = max(np.max(np.abs(total.real)), np.max(np.abs(total.imag)))

    # bit-true path, with the output saturation counted per block
    estimate, saturated = [], np.zeros((blocks, abt_bank.NUM_PAIRS), dtype=np.int64)
    previous = np.zeros((abt_bank.NUM_PAIRS, BLOCK), dtype=np.int64)
    for m in range(blocks):
        block = dac[:, m * BLOCK : (m + 1) * BLOCK]
        window = np.concatenate([previous, block], axis=1) * 64
        previous = block
        tx_re, tx_im, tx_exp = xf.forward_int(window[:, 0::2], window[:, 1::2], np.full(abt_bank.NUM_PAIRS, -6))
        tx_re, tx_im = xf.slots_to_bin_order(tx_re, tx_im)
        out_re, out_im, out_exp = model.sweep(tx_re, tx_im, tx_exp, active)
        limit = model.out_limit or (1 << (out_w - 1)) - 1
        saturated[m] = np.sum((np.abs(out_re) >= limit) | (np.abs(out_im) >= limit), axis=1)
        if out_share is not None and m >= first:
            out_share.append(max(np.abs(out_re).max(), np.abs(out_im).max()) / limit)
        out_re, out_im = xf.bin_order_to_slots(out_re, out_im)
        tracked = {} if core_peaks is not None else None
        t_re, t_im, t_exp = xf.inverse_int(out_re, out_im, out_exp, flip=True, fine=True, core_drop=core_drop,
                                           peaks=tracked)
        if core_peaks is not None and m >= first:
            for key, value in tracked.items():
                core_peaks[key] = max(core_peaks.get(key, 0), int(value.max()))
        samples = np.empty((abt_bank.NUM_PAIRS, BLOCK))
        samples[:, 0::2] = t_re[:, :32] * 2.0 ** t_exp[:, None]
        samples[:, 1::2] = t_im[:, :32] * 2.0 ** t_exp[:, None]
        estimate.append(samples)
    estimate = np.concatenate(estimate, axis=1)
    held = abt_bank.held_taps(model)
    reference = np.zeros_like(estimate)
    for pair in range(abt_bank.NUM_PAIRS):
        for part in range(abt_bank.PARTS):
            if not active[part]:
                continue
            response = np.concatenate([np.zeros(BLOCK * abt_bank.part_delay(part)), held[pair, part, :BLOCK]])
            source = dac[abt_bank.part_source(pair, part)].astype(float)
            reference[pair] += np.convolve(source, response)[: source.size]
    error = (estimate - reference).reshape(abt_bank.NUM_PAIRS, blocks, BLOCK)
    error_rms = np.sqrt(np.mean(error**2, axis=2)).T
    return peaks[first:], saturated[first:], error_rms[first:]


def study(channel_name, rate, seed):
    channel = abt_plant.Channel(channel_name, rate)
    taps, active = channel_taps(channel)
    coef = post_cursors(channel)
    bins = tone_bins(taps)
    rng = np.random.default_rng(seed)
    phases = []
    for phase in range(BLOCK):
        lead = LEAD_BLOCKS * BLOCK + phase
        dac = burst_codes(coef, bins, lead, rng)
        peaks, saturated, error_rms = block_figures(taps, active, dac, LEAD_BLOCKS - 4)
        growth = peaks[1:] / peaks[:-1]
        phases.append({
            "phase": phase,
            "growth": growth.max(axis=0).tolist(),
            "saturated": saturated.sum(axis=0).tolist(),
            "error_rms_max": error_rms.max(axis=0).tolist(),
            "error_rms_quiet": np.median(error_rms, axis=0).tolist(),
            "dac_peak": int(np.max(np.abs(dac))),
        })
    crosstalk = channel.crosstalk(dac.astype(float))
    growth = np.array([p["growth"] for p in phases])
    return {
        "channel": channel_name,
        "rate": rate,
        "bins": bins,
        "amplitude": AMPLITUDE,
        "quiet_blocks": QUIET_BLOCKS,
        "tone_blocks": TONE_BLOCKS,
        "growth_min": float(growth.max(axis=1).min()),
        "growth_pair_min": growth.min(axis=0).tolist(),
        "saturated_phases": int(sum(1 for p in phases if sum(p["saturated"]) > 0)),
        "error_rms_max": float(max(max(p["error_rms_max"]) for p in phases)),
        "crosstalk_peak": float(np.max(np.abs(crosstalk[:, LEAD_BLOCKS * BLOCK :]))),
        "phases": phases,
    }


def read_dac(path):
    rows = [line.split() for line in pathlib.Path(path).read_text().splitlines() if line and line[0] != "#"]
    return np.array(rows, dtype=np.int64).T


def replay(path, channel_name, rate):
    """Figures of recorded DAC codes over every phase of the block grid."""
    channel = abt_plant.Channel(channel_name, rate)
    taps, active = channel_taps(channel)
    dac = read_dac(path)
    worst = []
    for phase in range(BLOCK):
        peaks, saturated, error_rms = block_figures(taps, active, dac[:, phase:], 9)
        growth = (peaks[1:] / peaks[:-1]).max(axis=0)
        worst.append((float(growth.max()), growth.tolist(), saturated.sum(axis=0).tolist(),
                      error_rms.max(axis=0).tolist()))
    low = min(worst, key=lambda item: item[0])
    return {
        "symbols": int(dac.shape[1]),
        "dac_peak": int(np.max(np.abs(dac))),
        "growth_min": low[0],
        "growth_max": max(item[0] for item in worst),
        "growth_pair_at_min": low[1],
        "saturated_phases": int(sum(1 for item in worst if sum(item[2]) > 0)),
        "error_rms_max": float(max(max(item[3]) for item in worst)),
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--channel", default="ref100m")
    parser.add_argument("--rate", default="5g")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dac", help="recorded DAC codes, one symbol per line, four columns")
    parser.add_argument("--json", action="store_true")
    args = parser.parse_args(argv)

    if args.dac:
        result = replay(args.dac, args.channel, args.rate)
    else:
        result = study(args.channel, args.rate, args.seed)
    if args.json:
        print(json.dumps({k: v for k, v in result.items() if k != "phases"}))
        return 0
    for key, value in result.items():
        if key != "phases":
            print(f"{key}: {value}")
    if "phases" in result:
        print("phase  growth per pair            saturated  error rms max")
        for p in result["phases"]:
            print(f"{p['phase']:5}  {np.round(p['growth'], 2)}  {p['saturated']}  {np.round(p['error_rms_max'], 2)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
