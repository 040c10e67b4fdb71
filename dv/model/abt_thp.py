"""Bit-true Tomlinson-Harashima precoder, receiver modulo and PAM16 slicer."""

import numpy as np

# FORMATS (rtl/pkg/abt_pkg.sv)
THP_TAPS = 24
THP_COEF_W = 14  # s3.10
THP_COEF_FRAC = 10
DAC_W = 10  # s4.5
DAC_FRAC = 5
SOFT_W = 12  # s4.7
SOFT_FRAC = 7
PAM_W = 4

# ROUNDING OF THE FEEDBACK SUM
ROUND_HALF_UP = "half_up"  # add half an LSB, then floor
ROUND_FLOOR = "floor"


def wrap(value, width):
    """Two's-complement wrap of an integer to width bits."""
    value = np.asarray(value, dtype=np.int64)
    half = 1 << (width - 1)
    return ((value + half) & ((1 << width) - 1)) - half


def level_of_code(code):
    return 2 * np.asarray(code, dtype=np.int64) - 15


def code_of_level(level):
    return (np.asarray(level, dtype=np.int64) + 15) // 2


def coef_to_int(coef):
    """Symbol-unit coefficients to s3.10 integers, rounded and saturated."""
    scaled = np.round(np.asarray(coef, dtype=float) * (1 << THP_COEF_FRAC)).astype(np.int64)
    limit = 1 << (THP_COEF_W - 1)
    return np.clip(scaled, -limit, limit - 1)


def round_shift(value, shift, mode):
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    if mode == ROUND_HALF_UP:
        return (value + (1 << (shift - 1))) >> shift
    if mode == ROUND_FLOOR:
        return value >> shift
    raise ValueError(f"unknown rounding {mode}")


class Precoder:
    """One pair's precoder. Coefficient b[k-1] multiplies v(n-k)."""

    def __init__(self, coef_int=None, rounding=ROUND_HALF_UP):
        self.coef = np.zeros(THP_TAPS, dtype=np.int64)
        if coef_int is not None:
            self.load(coef_int)
        self.rounding = rounding
        self.history = np.zeros(THP_TAPS, dtype=np.int64)  # v(n-1) first, DAC codes

    def load(self, coef_int):
        coef = np.asarray(coef_int, dtype=np.int64)
        assert coef.shape == (THP_TAPS,)
        limit = 1 << (THP_COEF_W - 1)
        assert np.all((coef >= -limit) & (coef < limit))
        self.coef = coef.copy()

    def feedback(self):
        """Feedback sum in DAC LSB, rounded from the full product sum."""
        acc = int(np.dot(self.coef, self.history))
        return int(round_shift(acc, THP_COEF_FRAC, self.rounding))

    def step(self, level, precode=True):
        """Returns the DAC code for one PAM16 level."""
        x = int(level) << DAC_FRAC
        if precode:
            v = int(wrap(x - self.feedback(), DAC_W))
        else:
            v = x
        self.history = np.roll(self.history, 1)
        self.history[0] = v
        return v

    def run(self, levels, precode=True):
        return np.array([self.step(x, precode) for x in levels], dtype=np.int64)


def receive_modulo(soft):
    """Wrap of an s4.7 value to [-16, 16)."""
    return wrap(soft, SOFT_W)


def slice_pam16(soft_wrapped):
    """PAM16 code of a wrapped s4.7 value: its top four bits with the sign inverted."""
    top = (np.asarray(soft_wrapped, dtype=np.int64) >> (SOFT_W - PAM_W)) & 0xF
    return top ^ 0x8


def to_soft(value):
    """Real value in symbol units to s4.7, rounded half up, before the wrap."""
    return np.floor(np.asarray(value, dtype=float) * (1 << SOFT_FRAC) + 0.5).astype(np.int64)


def back_to_back(codes, coef_int, rounding=ROUND_HALF_UP):
    """Precoder, channel 1 + B(z) in exact arithmetic, modulo and slicer.

    Returns the DAC codes and the decided codes.
    """
    pre = Precoder(coef_int, rounding)
    dac = pre.run(level_of_code(codes))
    coef = np.asarray(coef_int, dtype=np.int64)

    # channel output in units of 2^-(DAC_FRAC + THP_COEF_FRAC)
    full = dac << THP_COEF_FRAC
    for k in range(1, THP_TAPS + 1):
        full[k:] += coef[k - 1] * dac[:-k]

    # receiver s4.7 rounding, modulo and slicer
    soft = round_shift(full, DAC_FRAC + THP_COEF_FRAC - SOFT_FRAC, ROUND_HALF_UP)
    return dac, slice_pam16(receive_modulo(soft))
