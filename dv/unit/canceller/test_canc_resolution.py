"""Cancellation that the estimate path allows on the 100 m reference channel.

The channel's own echo and NEXT responses are loaded as coefficients, and random DAC codes
go through the TX FFT, the filter bank and the output IFFT. The TX FFT and the transform
core are the bit-true transform of the reference model in dv/model, the merge and the fine
output follow the transform note, and the filter bank is canc_model. The estimate is compared
with the linear convolution of the DAC codes with the taps that the coefficients hold.
"""

import pathlib
import sys

import numpy as np
import pytest

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "model"))
import abt_xform as xf  # noqa: E402
import canc_model as cm  # noqa: E402

CHANNELS = HERE.parents[1] / "tests" / "cases" / "channels"
TARGET_DB = 50.0
BLOCKS = 120
SETTLE = 12  # blocks before the delay line and the output exponent have settled
TX_EXP = -6  # DAC code placed 6 bits up in the stream word


def channel_taps(rate):
    """Time-domain taps [pair][partition][64] of every active partition, ADC LSB per DAC LSB."""
    span = 512 if rate == "5g" else 256
    next_span = 128 if rate == "5g" else 64
    echo = np.loadtxt(CHANNELS / f"ref100m_{rate}_echo.txt", comments="#").reshape(cm.PAIRS, span)
    cross = np.loadtxt(CHANNELS / f"ref100m_{rate}_next.txt", comments="#").reshape(
        cm.PAIRS, 3, next_span)
    active = cm.active_lanes(rate == "2g5", 8)
    taps = np.zeros((cm.PAIRS, cm.PARTS, 64))
    for pair in range(cm.PAIRS):
        for part in range(cm.PARTS):
            if not active[pair * cm.PARTS + part]:
                continue
            delay = cm.part_delay(part)
            if cm.part_is_echo(part):
                source = echo[pair]
            else:
                rank = [s for s in range(cm.PAIRS) if s != pair].index(cm.part_source(pair, part))
                source = cross[pair, rank]
            taps[pair, part] = source[64 * delay:64 * (delay + 1)]
    return taps, active


def load_coefficients(taps):
    """s2.17 coefficient spectra of the taps, and the 128 taps that they hold."""
    spectra = np.fft.rfft(np.concatenate([taps, np.zeros_like(taps)], axis=-1), axis=-1)
    re = np.clip(np.round(spectra.real * 2**cm.COEF_FRAC), -(1 << 19), (1 << 19) - 1)
    im = np.clip(np.round(spectra.imag * 2**cm.COEF_FRAC), -(1 << 19), (1 << 19) - 1)
    coef = [[None] * cm.SLOTS for _ in range(cm.LANES)]
    for pair in range(cm.PAIRS):
        for part in range(cm.PARTS):
            lane = pair * cm.PARTS + part
            coef[lane][0] = (int(re[pair, part, 0]), int(re[pair, part, 64]))
            for slot in range(1, cm.SLOTS):
                coef[lane][slot] = (int(re[pair, part, slot]), int(im[pair, part, slot]))
    held = np.fft.irfft((re + 1j * im) / 2**cm.COEF_FRAC, 128, axis=-1)
    return coef, held


def output_ifft(slots, exp):
    """Fine output IFFT of one spectrum in bin order: merge with (-1)^k, core, sat16(v).

    Returns the 64 kept samples in ADC LSB.
    """
    re = np.asarray(slots[:, 0], dtype=np.int64)[xf.SLOT_BIN]
    im = np.asarray(slots[:, 1], dtype=np.int64)[xf.SLOT_BIN]
    zr = np.zeros(64, dtype=np.int64)
    zi = np.zeros(64, dtype=np.int64)
    zr[0], zi[0] = re[0] + im[0], re[0] - im[0]
    zr[32], zi[32] = 2 * re[1], -2 * im[1]
    for period in range(1, 32):
        k = xf.SLOT_BIN[2 * period]
        ar, ai, br, bi = re[2 * period], im[2 * period], re[2 * period + 1], im[2 * period + 1]
        sr, si, dr, di = ar + br, ai - bi, ar - br, ai + bi
        ur, ui = xf.SPLIT_RE[k], -xf.SPLIT_IM[k]
        rr = (ur * dr - ui * di + (1 << 13)) >> 14
        ri = (ur * di + ui * dr + (1 << 13)) >> 14
        sign = -1 if k % 2 else 1
        zr[k], zi[k] = sign * (sr + rr), sign * (si + ri)
        zr[64 - k], zi[64 - k] = sign * (sr - rr), -sign * (si - ri)
    vr, vi = xf.core_int(zi, zr)
    points = np.clip(vi, -(1 << 15), (1 << 15) - 1), np.clip(vr, -(1 << 15), (1 << 15) - 1)
    samples = np.empty(64)
    samples[0::2] = points[0][:32]
    samples[1::2] = points[1][:32]
    return samples * 2.0 ** (exp + 1 - 2)


def estimate(rate, blocks=BLOCKS, seed=34):
    taps, active = channel_taps(rate)
    coef, held = load_coefficients(taps)
    dac = np.random.default_rng(seed).integers(-512, 512, (cm.PAIRS, blocks * 64))
    bank = cm.Canceller()
    previous = np.zeros((cm.PAIRS, 64), dtype=np.int64)
    out, exps = [], []
    saturated = 0
    ctl = {"echo_adapt": False, "next_adapt": False, "mu_echo": 0, "mu_next": 0,
           "freeze": [False] * cm.PAIRS, "echo_parts": 8, "rate_2g5": rate == "2g5"}
    for block in range(blocks):
        codes = dac[:, block * 64:(block + 1) * 64]
        window = np.concatenate([previous, codes], axis=1) * 64
        previous = codes
        tx_re, tx_im, tx_exp = xf.forward_int(window[:, 0::2], window[:, 1::2],
                                              np.full(cm.PAIRS, TX_EXP))
        tx_re, tx_im = xf.slots_to_bin_order(tx_re, tx_im)
        tx = np.stack([tx_re, tx_im], axis=-1)
        result = bank.sweep(block % cm.EPOCH_MOD, tx, [int(e) for e in tx_exp], ctl, write=coef)
        out.append([output_ifft(result["out"][pair], result["out_exp"][pair])
                    for pair in range(cm.PAIRS)])
        exps.append(result["out_exp"])
        if block >= SETTLE:
            saturated += int(np.sum(np.abs(result["out"]) >= cm.OUT_LIMIT))
    estimate = np.concatenate([np.array(block) for block in out], axis=1)

    reference = np.zeros_like(estimate)
    for pair in range(cm.PAIRS):
        for part in range(cm.PARTS):
            if not active[pair * cm.PARTS + part]:
                continue
            delay = cm.part_delay(part)
            response = np.concatenate([np.zeros(64 * delay), held[pair, part, :64]])
            source = dac[cm.part_source(pair, part)].astype(float)
            reference[pair] += np.convolve(source, response)[:source.size]
    kept = slice(SETTLE * 64, None)
    return estimate[:, kept], reference[:, kept], np.array(exps[SETTLE:]), saturated


@pytest.mark.parametrize("rate", ["5g", "2g5"])
def test_estimate_resolution(rate):
    est, reference, exps, saturated = estimate(rate)
    error = est - reference
    ceiling = 10 * np.log10(np.sum(reference**2, axis=1) / np.sum(error**2, axis=1))
    print(f"ref100m {rate}: output exponents {exps.min()}..{exps.max()}, "
          f"estimate rms {np.sqrt(np.mean(reference**2)):.1f} ADC LSB, "
          f"error rms {np.sqrt(np.mean(error**2)):.3f} ADC LSB, saturated {saturated}, "
          f"ceiling per pair {np.round(ceiling, 1)} dB")
    assert np.all(ceiling >= TARGET_DB)
