"""Bit-true sweep of the spectral filter bank, from the filter bank note."""

import numpy as np

import abt_xform as xf

NUM_PAIRS = 4
SLOTS = 64
PARTS = 14
ECHO_PARTS = 8
NEXT_BASE = 8
FDL_TAPS = 12  # delays 0 (newest) to 11

# FORMATS
SPEC_W = 14
SPEC_ROUND = 1  # stored X drops one bit, exponent + 1
COEF_W = 20
COEF_FRAC = 17
PROD_DROP = 8
ALIGN_MAX = 27
SUM_LSB = 9  # the sum has LSB 2^(e_max - 9)
OUT_W = 18
OUT_LIMIT = (1 << (OUT_W - 1)) - 32  # keeps the merge of the output IFFT inside its 20-bit core
RESET_SHIFT = 8  # output shift after reset or a block forced to zero
MAX_SHIFT = 16
PEAK_TARGET = 17  # output width of the previous block's peak, one bit spare
LEVEL_FRAC = 3  # mantissa bits of a block's log peak
LEVEL_AVG = 4  # the level moves by 1/16 of each step
LEVEL_MARGIN = 26  # eighths of a bit between the level and the output's half scale


def saturate(value, width):
    limit = 1 << (width - 1)
    return np.clip(value, -limit, limit - 1)


def out_limit(out_w):
    """Largest output magnitude: +-OUT_LIMIT for the design's word, the full two's complement
    range of any other width."""
    return OUT_LIMIT if out_w == OUT_W else None


def floor_shift(value, shift):
    return np.asarray(value, dtype=np.int64) >> shift


def part_source(pair, part):
    if part < NEXT_BASE:
        return pair
    others = [s for s in range(NUM_PAIRS) if s != pair]
    return others[(part - NEXT_BASE) // 2]


def part_delay(part):
    return part if part < NEXT_BASE else (part - NEXT_BASE) % 2


def active_set(rate, echo_parts):
    """Active partitions per receive pair (the same for all pairs)."""
    active = np.zeros(PARTS, dtype=bool)
    if rate == "5g":
        active[:echo_parts] = True
        active[NEXT_BASE:] = True
    else:
        active[: (echo_parts + 1) // 2] = True
        active[NEXT_BASE::2] = True
    return active


class Bank:
    """FDL, coefficients and MAC lanes. Spectra are complex integer arrays of
    64 slots in bin order, slot 0 holding bin 0 in re and bin 64 in im."""

    def __init__(self, out_w=OUT_W, margin=LEVEL_MARGIN):
        self.out_w = out_w
        self.out_limit = out_limit(out_w)
        self.fdl_re = np.zeros((NUM_PAIRS, FDL_TAPS, SLOTS), dtype=np.int64)
        self.fdl_im = np.zeros((NUM_PAIRS, FDL_TAPS, SLOTS), dtype=np.int64)
        self.fdl_exp = np.zeros((NUM_PAIRS, FDL_TAPS), dtype=np.int64)
        self.held = np.zeros((NUM_PAIRS, FDL_TAPS), dtype=bool)  # written since restart
        self.coef_re = np.zeros((NUM_PAIRS, PARTS, SLOTS), dtype=np.int64)
        self.coef_im = np.zeros((NUM_PAIRS, PARTS, SLOTS), dtype=np.int64)

        self.shift = [OutputShift(margin, out_w) for _ in range(NUM_PAIRS)]

    def restart(self):
        self.held[:] = False

    def store(self, tx_re, tx_im, tx_exp):
        """Rounds the newest TX spectra and shifts them into delay 0."""
        half = 1 << (SPEC_ROUND - 1)
        re = saturate(floor_shift(np.asarray(tx_re) + half, SPEC_ROUND), SPEC_W)
        im = saturate(floor_shift(np.asarray(tx_im) + half, SPEC_ROUND), SPEC_W)
        for data in (self.fdl_re, self.fdl_im, self.fdl_exp, self.held):
            data[:, 1:] = data[:, :-1].copy()
        self.fdl_re[:, 0] = re
        self.fdl_im[:, 0] = im
        self.fdl_exp[:, 0] = np.asarray(tx_exp) + SPEC_ROUND
        self.held[:, 0] = True

    def sweep(self, tx_re, tx_im, tx_exp, active, forced_zero=False):
        """One block. Returns the output spectra (re, im) and their exponents.

        forced_zero marks a block whose output the bank sends as zero because
        its coefficients were not yet written; the next block then restarts
        the shift prediction.
        """
        self.store(tx_re, tx_im, tx_exp)
        out_re = np.zeros((NUM_PAIRS, SLOTS), dtype=np.int64)
        out_im = np.zeros((NUM_PAIRS, SLOTS), dtype=np.int64)
        out_exp = np.zeros(NUM_PAIRS, dtype=np.int64)

        for pair in range(NUM_PAIRS):
            lanes = [(j, part_source(pair, j), part_delay(j)) for j in range(PARTS) if active[j]]
            exps = [self.fdl_exp[src, d] for _, src, d in lanes if self.held[src, d]]
            e_max = max(exps) if exps else 0
            acc_re = np.zeros(SLOTS, dtype=np.int64)
            acc_im = np.zeros(SLOTS, dtype=np.int64)
            for j, src, d in lanes:
                if not self.held[src, d]:
                    continue
                xr, xi = self.fdl_re[src, d], self.fdl_im[src, d]
                wr, wi = self.coef_re[pair, j], self.coef_im[pair, j]
                pr = wr * xr - wi * xi
                pi = wr * xi + wi * xr
                pr[0] = wr[0] * xr[0]  # bins 0 and 64 are real
                pi[0] = wi[0] * xi[0]
                align = int(np.clip(e_max - self.fdl_exp[src, d], 0, ALIGN_MAX))
                acc_re += floor_shift(floor_shift(pr, PROD_DROP), align)
                acc_im += floor_shift(floor_shift(pi, PROD_DROP), align)

            # block-floating output, shift predicted from the previous block
            lsb = e_max - SUM_LSB
            shift = self.shift[pair].next(lsb)
            out_re[pair] = self.out_round(acc_re, shift)
            out_im[pair] = self.out_round(acc_im, shift)
            out_exp[pair] = lsb + shift
            if forced_zero:
                self.shift[pair].clear()
            else:
                self.shift[pair].push(peak(np.concatenate([acc_re, acc_im])), lsb)
        if forced_zero:
            out_re[:], out_im[:] = 0, 0
        return out_re, out_im, out_exp

    def out_round(self, sums, shift):
        """Half up for any shift, then saturation."""
        rounded = floor_shift(floor_shift(2 * sums, shift) + 1, 1)
        if self.out_limit is None:
            return saturate(rounded, self.out_w)
        return np.clip(rounded, -self.out_limit, self.out_limit)


def peak(values):
    """Largest magnitude of a block's sums, v for v >= 0 and -v - 1 below."""
    return max(int(v if v >= 0 else ~v) for v in values)


def width(values):
    """Smallest w with -2^(w-1) <= v < 2^(w-1) for every value."""
    return peak(values).bit_length() + 1


def log_peak(magnitude, lsb):
    """log2 of a peak above 0 in eighths of a bit, leading one and three bits below it, plus the LSB exponent."""
    lead = int(magnitude).bit_length() - 1
    mantissa = (int(magnitude) << LEVEL_FRAC >> lead) - (1 << LEVEL_FRAC)
    return ((lead + lsb) << LEVEL_FRAC) + mantissa


class OutputShift:
    """Output shift of one receive pair, from the previous block's peak and a slow level.

    margin None leaves the level out, which is the rule of the previous block alone. out_w is
    the width of the output word, and both targets move with it."""

    def __init__(self, margin=LEVEL_MARGIN, out_w=OUT_W):
        self.margin = margin
        self.target = PEAK_TARGET + out_w - OUT_W
        self.clear()

    def clear(self):
        self.raised = False  # the level raised the last shift above the previous peak's
        self.width = None  # width and LSB exponent of the previous block's peak
        self.lsb = 0
        self.pending = None  # log peak of the previous block, not yet in the level
        self.level = None  # eighths of a bit, LEVEL_AVG more fraction bits

    def next(self, lsb):
        """Shift of a block whose sum LSB exponent is lsb."""
        self.raised = False
        if self.width is None:
            return RESET_SHIFT
        wanted = self.width + self.lsb - lsb - self.target
        if self.level is not None and self.margin is not None:
            margin = self.margin << LEVEL_AVG
            from_level = ((self.level + margin) >> (LEVEL_FRAC + LEVEL_AVG)) - lsb - self.target + 1
            self.raised = from_level > max(wanted, 0) and wanted < MAX_SHIFT
            wanted = max(wanted, from_level)
        return int(np.clip(wanted, 0, MAX_SHIFT))

    def push(self, magnitude, lsb):
        """Takes the peak of the block just summed. The level takes each peak one block later."""
        if self.pending is not None:
            step = self.pending << LEVEL_AVG
            self.level = step if self.level is None else self.level + ((step - self.level) >> LEVEL_AVG)
        self.pending = log_peak(magnitude, lsb) if magnitude else None  # a zero block holds the level
        self.width = int(magnitude).bit_length() + 1
        self.lsb = lsb


def value(re, im, exp):
    """Complex value of integer spectra with per-row block exponents."""
    scale = 2.0 ** np.asarray(exp, dtype=float)
    return (np.asarray(re) + 1j * np.asarray(im)) * scale[..., None]


# BIT-TRUE ESTIMATE PATH
def load_taps(model, taps):
    """Coefficients (s2.17) from 64 time-domain taps per partition, ADC LSB per DAC LSB."""
    spectra = np.fft.rfft(np.concatenate([taps, np.zeros_like(taps)], axis=-1), axis=-1)
    slots = np.array(spectra[..., :SLOTS])
    slots[..., 0] = spectra[..., 0].real + 1j * spectra[..., SLOTS].real
    model.coef_re[:] = saturate(np.round(slots.real * 2**COEF_FRAC).astype(np.int64), COEF_W)
    model.coef_im[:] = saturate(np.round(slots.imag * 2**COEF_FRAC).astype(np.int64), COEF_W)


def held_taps(model):
    """Time-domain taps (128 per partition) that the stored coefficients hold."""
    slots = (model.coef_re + 1j * model.coef_im) / 2**COEF_FRAC
    bins = np.zeros(slots.shape[:-1] + (SLOTS + 1,), dtype=complex)
    bins[..., 0] = slots[..., 0].real
    bins[..., SLOTS] = slots[..., 0].imag
    bins[..., 1:SLOTS] = slots[..., 1:]
    return np.fft.irfft(bins, 2 * SLOTS, axis=-1)


def estimate_blocks(model, dac, active, core_drop=0, peaks=None):
    """Echo and NEXT estimate through the TX FFT, the sweep and the output IFFT.

    dac holds the DAC codes of the four pairs, a whole number of blocks. Returns
    the estimate in ADC LSB and the exponent of its last block. core_drop and
    peaks go to the output IFFT (abt_xform.inverse_int).
    """
    previous = np.zeros((NUM_PAIRS, 64), dtype=np.int64)
    out = []
    for m in range(dac.shape[1] // 64):
        block = dac[:, m * 64 : (m + 1) * 64]
        window = np.concatenate([previous, block], axis=1) * 64
        previous = block
        tx_re, tx_im, tx_exp = xf.forward_int(window[:, 0::2], window[:, 1::2], np.full(NUM_PAIRS, -6))
        tx_re, tx_im = xf.slots_to_bin_order(tx_re, tx_im)
        out_re, out_im, out_exp = model.sweep(tx_re, tx_im, tx_exp, active)
        out_re, out_im = xf.bin_order_to_slots(out_re, out_im)
        t_re, t_im, t_exp = xf.inverse_int(out_re, out_im, out_exp, flip=True, fine=True, core_drop=core_drop,
                                           peaks=peaks)
        samples = np.empty((NUM_PAIRS, 64))
        samples[:, 0::2] = t_re[:, :32] * 2.0 ** t_exp[:, None]
        samples[:, 1::2] = t_im[:, :32] * 2.0 ** t_exp[:, None]
        out.append(samples)
    return np.concatenate(out, axis=1), t_exp
