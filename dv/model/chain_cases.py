"""Shared setup of the bit-true estimate path tests."""

import numpy as np

import abt_bank as bank
import abt_canceller as canc
import abt_plant as plant

CASES = [("ref100m", "5g"), ("ref100m", "2g5"), ("short10m", "5g")]
SETTLE_BLOCKS = 12


def run(name, rate, blocks=24, seed=34, out_w=bank.OUT_W, margin=bank.LEVEL_MARGIN, core_drop=0, peaks=None):
    """The channel's own echo and NEXT as coefficients, random DAC codes.

    Returns the bit-true estimate, the direct convolution with the taps the
    coefficients hold, and the estimate's LSB in ADC LSB. The other arguments
    go to the bank and the output IFFT, for a wider output word.
    """
    channel = plant.Channel(name, rate)
    model = bank.Bank(out_w, margin)
    active = bank.active_set(rate, 8)
    taps = np.zeros((4, bank.PARTS, 64))
    for pair in range(4):
        others = [s for s in range(4) if s != pair]
        for j in np.flatnonzero(active):
            src, d = bank.part_source(pair, j), bank.part_delay(j)
            source = channel.echo[pair] if j < bank.NEXT_BASE else channel.next[pair, others.index(src)]
            taps[pair, j] = source[64 * d : 64 * (d + 1)]
    bank.load_taps(model, taps)
    held = bank.held_taps(model)

    dac = np.random.default_rng(seed).integers(-512, 512, (4, blocks * 64))
    estimate, exp = bank.estimate_blocks(model, dac, active, core_drop, peaks)
    reference = np.zeros_like(estimate)
    for pair in range(4):
        for j in np.flatnonzero(active):
            src, d = bank.part_source(pair, j), bank.part_delay(j)
            full = np.concatenate([np.zeros(64 * d), held[pair, j, :64]])
            reference[pair] += canc.linear_reference(dac[src].astype(float), full)
    settled = slice(SETTLE_BLOCKS * 64, None)
    return estimate[:, settled], reference[:, settled], 2.0 ** int(np.max(exp))
