"""Partitioned overlap-save filtering against direct time-domain convolution."""

import numpy as np
import pytest

import abt_canceller as canc

LSB_LIMIT = 2.0  # requirement: within 2 LSB of the equivalent time-domain taps


def random_bank(rate, rng, tap_scale):
    bank = canc.SpectralCanceller(rate)
    for rx in range(canc.NUM_PAIRS):
        for part in range(14):
            if bank.active[rx, part]:
                bank.set_taps(rx, part, rng.normal(0, tap_scale, canc.BLOCK) * np.exp(-part / 3))
    return bank


def direct_output(bank, tx):
    out = np.zeros_like(tx)
    n = tx.shape[1]
    for rx in range(canc.NUM_PAIRS):
        for src in range(canc.NUM_PAIRS):
            taps = bank.equivalent_taps(rx, src)
            out[rx] += canc.linear_reference(tx[src], taps)[:n]
    return out


@pytest.mark.parametrize("rate", ["5g", "2g5"])
def test_constrained_bank_is_linear_convolution(rate):
    rng = np.random.default_rng(31)
    bank = random_bank(rate, rng, 0.05)
    tx = rng.integers(-512, 512, size=(canc.NUM_PAIRS, 40 * canc.BLOCK)).astype(float)
    est = np.concatenate([bank.estimate(tx[:, m * 64 : (m + 1) * 64]) for m in range(40)], axis=1)
    ref = direct_output(bank, tx)
    worst = np.max(np.abs(np.round(est) - np.round(ref)))
    print(f"{rate}: largest difference {np.max(np.abs(est - ref)):.2e}, rounded {worst:.0f} LSB")
    assert worst <= LSB_LIMIT
    assert np.max(np.abs(est - ref)) < 1e-6


def test_unconstrained_coefficients_are_circular():
    # a spectrum with energy in taps 64..127 wraps into the kept half, which
    # is exactly what the gradient constraint must remove
    rng = np.random.default_rng(32)
    bank = canc.SpectralCanceller("5g")
    taps = np.zeros(128)
    taps[100] = 1.0
    bank.coef[0, 0] = np.fft.rfft(taps)
    tx = rng.integers(-512, 512, size=(canc.NUM_PAIRS, 8 * canc.BLOCK)).astype(float)
    est = np.concatenate([bank.estimate(tx[:, m * 64 : (m + 1) * 64]) for m in range(8)], axis=1)
    assert np.max(np.abs(est[0] - canc.linear_reference(tx[0], np.eye(128)[100])[: est.shape[1]])) > 100


def test_round_robin_constraint_clears_the_tail():
    bank = canc.SpectralCanceller("5g")
    rng = np.random.default_rng(33)
    bank.coef[:] = np.fft.rfft(rng.normal(size=(canc.NUM_PAIRS, 14, 128)), axis=-1)
    bank.adapt_echo = True
    bank.adapt_next = True
    for _ in range(len(bank.order) + bank.constraint_latency):
        bank.estimate(np.zeros((canc.NUM_PAIRS, canc.BLOCK)))
    for rx, part in bank.order:
        assert np.max(np.abs(bank.taps(rx, part)[64:])) < 1e-12

