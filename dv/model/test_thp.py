"""Precoder, receiver modulo and slicer against independent arithmetic."""

import math
from fractions import Fraction

import numpy as np
import pytest

import abt_thp as thp


def reference_precoder(levels, coef_int, rounding):
    """Exact rational arithmetic, wrap written as a modulo of 32."""
    coef = [Fraction(int(c), 1024) for c in coef_int]
    history = [Fraction(0)] * thp.THP_TAPS
    out, pre_wrap = [], []
    for x in levels:
        total = sum(b * v for b, v in zip(coef, history))
        if rounding == thp.ROUND_HALF_UP:
            fed = Fraction(math.floor(total * 32 + Fraction(1, 2)), 32)
        else:
            fed = Fraction(math.floor(total * 32), 32)
        value = Fraction(int(x)) - fed
        pre_wrap.append(value)
        v = (value + 16) % 32 - 16
        out.append(int(v * 32))
        history = [v] + history[:-1]
    return np.array(out), pre_wrap


def random_set(rng, scale):
    taps = rng.normal(0, scale, thp.THP_TAPS) * np.exp(-np.arange(thp.THP_TAPS) / 6)
    return thp.coef_to_int(taps)


@pytest.mark.parametrize("rounding", [thp.ROUND_HALF_UP, thp.ROUND_FLOOR])
def test_precoder_matches_rational_reference(rounding):
    rng = np.random.default_rng(11)
    for trial in range(6):
        coef = random_set(rng, 0.5 + trial)
        codes = rng.integers(0, 16, 400)
        model = thp.Precoder(coef, rounding).run(thp.level_of_code(codes))
        expected, _ = reference_precoder(thp.level_of_code(codes), coef, rounding)
        assert np.array_equal(model, expected)


def test_full_range_coefficients_stay_in_range():
    rng = np.random.default_rng(12)
    limit = 1 << (thp.THP_COEF_W - 1)
    coef = rng.integers(-limit, limit, thp.THP_TAPS)
    dac = thp.Precoder(coef).run(thp.level_of_code(rng.integers(0, 16, 2000)))
    assert dac.min() >= -512 and dac.max() <= 511
    assert dac.min() < -480 and dac.max() > 480


def test_bypass_sends_the_level():
    codes = np.arange(16)
    dac = thp.Precoder(random_set(np.random.default_rng(1), 1.0)).run(thp.level_of_code(codes), precode=False)
    assert np.array_equal(dac, (2 * codes - 15) * 32)


@pytest.mark.parametrize("scale", [0.3, 1.0, 3.0])
def test_back_to_back_returns_the_symbols(scale):
    rng = np.random.default_rng(13)
    for _ in range(4):
        coef = random_set(rng, scale)
        codes = rng.integers(0, 16, 3000)
        _, decided = thp.back_to_back(codes, coef)
        assert np.array_equal(decided, codes)


def test_sums_landing_on_plus_and_minus_16():
    # b1 = 1 makes the feedback the previous code exactly, so x - v(n-1)
    # reaches +16 (x = 15 after v = -1) and -16 (x = -1 after v = 15).
    coef = np.zeros(thp.THP_TAPS, dtype=np.int64)
    coef[0] = 1024
    levels = np.array([-1, 15, -1, -1, 15, 1, -15, 1, -1, 15])
    codes = thp.code_of_level(levels)
    dac, decided = thp.back_to_back(codes, coef)
    _, pre_wrap = reference_precoder(levels, coef, thp.ROUND_HALF_UP)
    assert Fraction(16) in pre_wrap and Fraction(-16) in pre_wrap
    for value, code in zip(pre_wrap, dac):
        if value == 16 or value == -16:
            assert code == -512
    assert np.array_equal(decided, codes)

    # random integer-valued sets hit both edges many times
    rng = np.random.default_rng(14)
    hits = {16: 0, -16: 0}
    for _ in range(20):
        coef = np.zeros(thp.THP_TAPS, dtype=np.int64)
        coef[:3] = rng.integers(-2, 3, 3) * 1024
        codes = rng.integers(0, 16, 500)
        dac, decided = thp.back_to_back(codes, coef)
        expected, pre_wrap = reference_precoder(thp.level_of_code(codes), coef, thp.ROUND_HALF_UP)
        assert np.array_equal(dac, expected)
        assert np.array_equal(decided, codes)
        for value in pre_wrap:
            if value in (16, -16):
                hits[int(value)] += 1
    print(f"sums on +16: {hits[16]}, on -16: {hits[-16]}")
    assert hits[16] > 10 and hits[-16] > 10


def test_receive_modulo_and_slicer_exhaustive():
    soft = np.arange(-(1 << 14), 1 << 14)  # wider than s4.7
    wrapped = thp.receive_modulo(soft)
    assert wrapped.min() == -2048 and wrapped.max() == 2047
    assert np.all((soft - wrapped) % 4096 == 0)
    codes = thp.slice_pam16(wrapped)
    value = wrapped / 128.0
    nearest = np.clip(np.floor((value + 16) / 2), 0, 15)
    assert np.array_equal(codes, nearest)
    # every code is the nearest odd level
    assert np.all(np.abs(value - thp.level_of_code(codes)) <= 1.0)
