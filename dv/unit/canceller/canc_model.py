"""Bit-true block model of the spectral filter bank and the coefficient update.

Written from doc/units/fbank.rst and doc/units/update.rst. One call of Canceller.sweep()
covers one block: the filter output of the block, the coefficient words written back, the
constraint launch and the reciprocal table after the block.
"""

import pathlib
import re

import numpy as np

PAIRS = 4
SLOTS = 64
BINS = 65
PARTS = 14
ECHO_PARTS = 8
NEXT_BASE = 8
LANES = PAIRS * PARTS
GRAD_PER_PAIR = 7
# The update delays are design constants of the package, so the model takes them from there.
_PKG = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "abt_pkg.sv"
DELAY = int(re.search(r"UPDATE_DELAY_5G\s*=\s*(\d+)", _PKG.read_text()).group(1))
DELAY_2G5 = int(re.search(r"UPDATE_DELAY_2G5\s*=\s*(\d+)", _PKG.read_text()).group(1))


def update_delay(rate_2g5):
    return DELAY_2G5 if rate_2g5 else DELAY

FDL_TAPS = ECHO_PARTS + DELAY

SPEC_W = 14
SPEC_DROP = 1  # LSBs dropped from the 16-bit transform word, exponent + 1
XF_W = 16
OUT_W = 18  # output spectra of the filter bank
OUT_LIMIT = (1 << (OUT_W - 1)) - 32  # keeps the merge of the output IFFT inside its 20-bit core
COEF_W = 20
COEF_FRAC = 17
SERR_W = 16
DELTA_W = COEF_W + 1
ALIGN_W = 28
PROD_DROP = 8
OUT_SHIFT_DEFAULT = 8  # output shift after a block without data
OUT_SHIFT_MAX = 16
OUT_PEAK_TARGET = 17  # predicted peak width at the output, one bit below the 18-bit range
OUT_LEVEL_MANT = 3  # bits below the leading one in a block's log peak
OUT_LEVEL_AVG = 4  # the slow level moves by 2^-4 of each step
OUT_LEVEL_MARGIN = 26  # 3.25 bits in eighths, from the level to the output's half scale
POW_W = 18
POW_SHIFT = 10
POW_ALPHA = 3
POW_FLOOR = 1 << 12
ERR_SHIFT = 3
SHIFT_BIAS = 6
CON_DROP = COEF_W - XF_W
CON_EXP = CON_DROP - COEF_FRAC  # exponent of the launched coefficients
CON_EXP_BIAS = 16  # constraint streams carry their exponent plus this
IN_FLIGHT = 8
EPOCH_MOD = 16


def recip_seeds():
    return [round((1 << 10) / (1 + (i + 0.5) / 64)) for i in range(64)]


SEEDS = recip_seeds()


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def wrap_exp(value):
    value &= 0x1F
    return value - 32 if value >= 16 else value


def sum_width(value):
    """Bits of the smallest two's complement word that holds value."""
    value = int(value)
    return (value if value >= 0 else -value - 1).bit_length() + 1


def log_eighths(magnitude, base):
    """log2 of magnitude * 2^base in eighths of a bit, from the leading one and three bits below."""
    magnitude = int(magnitude)
    lead = magnitude.bit_length() - 1
    return 8 * (lead + base) + (((magnitude << OUT_LEVEL_MANT) >> lead) & 7)


def out_round(value, shift):
    """Half up for any shift, then symmetric saturation to +-OUT_LIMIT."""
    return max(-OUT_LIMIT, min(OUT_LIMIT, (((2 * int(value)) >> shift) + 1) >> 1))


def spec_round(value):
    return sat((value + (1 << (SPEC_DROP - 1))) >> SPEC_DROP, SPEC_W)


def part_is_echo(part):
    return part < NEXT_BASE


def part_source(pair, part):
    if part_is_echo(part):
        return pair
    rank = (part - NEXT_BASE) // 2
    return rank if rank < pair else rank + 1


def part_delay(part):
    return part if part_is_echo(part) else (part - NEXT_BASE) % 2


def grad_lane_part(lane, second):
    if lane == GRAD_PER_PAIR - 1:
        return 7 if second else 6
    return NEXT_BASE + lane if second else lane


def part_grad_lane(part):
    if part >= NEXT_BASE:
        return part - NEXT_BASE
    return min(part, GRAD_PER_PAIR - 1)


def active_lanes(rate_2g5, echo_parts):
    # A 2.5G partition spans two 5G ones: ceil(echo_parts / 2) keeps the cable span.
    if rate_2g5:
        echo_parts = (echo_parts + 1) // 2
    active = []
    for pair in range(PAIRS):
        for part in range(PARTS):
            if part_is_echo(part):
                active.append(part < echo_parts)
            else:
                active.append((not rate_2g5) or part_delay(part) == 0)
    return active


def complex_product(w_re, w_im, x_re, x_im, slot):
    """Filter product W*X; slot 0 carries bins 0 and 64 as two real products."""
    if slot == 0:
        return w_re * x_re, w_im * x_im
    return w_re * x_re - w_im * x_im, w_re * x_im + w_im * x_re


def grad_product(x_re, x_im, e_re, e_im, slot):
    """Gradient product conj(X)*E; slot 0 carries bins 0 and 64."""
    if slot == 0:
        return e_re * x_re, x_im * e_im
    return x_re * e_re + x_im * e_im, x_re * e_im - x_im * e_re


def pow_scale(square, exponent):
    shift = 2 * exponent - POW_SHIFT
    value = square << shift if shift >= 0 else square >> (-shift)
    return min(value, (1 << POW_W) - 1)


def pow_smooth(old, inst, init):
    if not init:
        return inst
    return old + ((inst - old) >> POW_ALPHA)


def reciprocal(total):
    lead = total.bit_length() - 1
    mant = (total << (20 - lead)) >> 5
    seed = SEEDS[(mant >> 9) & 0x3F]
    estimate = mant * seed
    correction = ((1 << 26) - estimate) >> 10
    refined = seed * correction
    mantissa = min((refined + (1 << 8)) >> 9, (1 << 16) - 1)
    return mantissa, lead


def serr_round(value, mantissa, lead):
    shift = lead + ERR_SHIFT
    return sat((value * mantissa + (1 << (shift - 1))) >> shift, SERR_W)


def delta_round(value, shift):
    bias = (1 << (shift - 1)) if shift > 0 else 0
    return sat((value + bias) >> shift, DELTA_W)


def correction(value, exponent):
    # Below -(XF_W + 1) every value rounds to zero, so the shift stops there.
    shift = min(max(exponent - CON_EXP_BIAS + COEF_FRAC, -(XF_W + 1)), 24)
    wide = -(value << 24)
    if shift < 24:
        wide += 1 << (24 - 1 - shift)
    return sat(wide >> (24 - shift), DELTA_W)


def con_shift(coef_words):
    """Launch scale from a partition's peak: the largest k <= CON_DROP that keeps every
    launched component below 2^(XF_W - 2)."""
    bits = 0
    for word in coef_words:
        for value in word:
            bits |= value if value >= 0 else ~value
    shift = 0
    for k in range(1, CON_DROP + 1):
        if bits >> (XF_W - 2 + CON_DROP - k) == 0:
            shift = k
    return shift


def res_scale(value, exponent):
    """Restored word: sat20(floor(d * 2^(e + 1) + 1/2))."""
    if exponent + 1 >= 0:
        return sat(value << (exponent + 1), COEF_W)
    drop = -(exponent + 1)
    return sat((value + (1 << (drop - 1))) >> drop, COEF_W)


def con_round(value, shift=0):
    drop = CON_DROP - shift
    if drop > 0:
        value = (value + (1 << (drop - 1))) >> drop
    return sat(value, XF_W)


def first_from(mask, start):
    for offset in range(LANES):
        lane = (start + offset) % LANES
        if mask[lane]:
            return lane
    return None


class Canceller:
    """State of the filter bank and the update between sweeps."""

    def __init__(self):
        self.history = []  # stored spectra, newest first: (data[pair][slot] complex ints, exps)
        self.stored_exp = [[0] * (FDL_TAPS - 1) for _ in range(PAIRS)]
        self.fill = 0
        self.coef = None  # [lane][slot] (re, im), None until written
        self.coef_swept = False
        self.out_peak = [None] * PAIRS  # (width of the largest sum, sum LSB exponent)
        self.out_last = [None] * PAIRS  # log peak of the last block, not yet in the level
        self.out_level = [None] * PAIRS  # slow level in 2^-7 bit
        self.power = [[0] * BINS for _ in range(PAIRS)]
        self.pow_init = [False] * PAIRS
        self.recip = [None] * BINS
        self.recip_passes = 0
        self.passes_before = 0  # passes completed when the latest sweep started
        self.serr = None  # (epoch, exps, data[pair][slot])
        self.flight = [None] * IN_FLIGHT
        self.armed = None
        self.candidate = None
        self.search_from = 0
        self.measure = None  # (candidate, launch shift) from the words written last sweep
        self.clear_pending = True

    # FILTER BANK
    def fdl_word(self, tx):
        """Spectra at delays 0..11 for this sweep, invalid delays zero."""
        word = []
        for pair in range(PAIRS):
            row = [tx[pair]]
            for delay in range(1, FDL_TAPS):
                if delay <= self.fill and delay <= len(self.history):
                    row.append(self.history[delay - 1][pair])
                else:
                    row.append(np.zeros((SLOTS, 2), dtype=np.int64))
            word.append(row)
        return word

    def fdl_exps(self, tx_exp):
        return [[tx_exp[pair]] + self.stored_exp[pair] for pair in range(PAIRS)]

    def filter_output(self, word, exps, coef, active, coef_ok):
        out = np.zeros((PAIRS, SLOTS, 2), dtype=np.int64)
        out_exp = []
        for pair in range(PAIRS):
            used = [part for part in range(PARTS)
                    if active[pair * PARTS + part] and part_delay(part) <= self.fill]
            largest = max((exps[part_source(pair, part)][part_delay(part)] for part in used),
                          default=0)
            base = largest + PROD_DROP - COEF_FRAC
            if self.out_peak[pair] is None:
                shift = OUT_SHIFT_DEFAULT
            else:
                width, previous = self.out_peak[pair]
                wanted = width + previous - base - OUT_PEAK_TARGET
                if self.out_level[pair] is not None:
                    level = (self.out_level[pair] + (OUT_LEVEL_MARGIN << OUT_LEVEL_AVG)) >> 7
                    wanted = max(wanted, level - base - OUT_PEAK_TARGET + 1)
                shift = min(max(wanted, 0), OUT_SHIFT_MAX)
            assert not coef_ok or -16 <= base + shift < 16, "output exponent out of range"
            out_exp.append(wrap_exp(base + shift))
            peak = 1
            top = 0
            for slot in range(SLOTS):
                total = [0, 0]
                for part in range(PARTS):
                    lane = pair * PARTS + part
                    if not active[lane]:
                        continue
                    gap = largest - exps[part_source(pair, part)][part_delay(part)]
                    align = min(max(gap, 0), ALIGN_W - 1)
                    x = word[part_source(pair, part)][part_delay(part)][slot]
                    w = coef[lane][slot]
                    for comp, prod in enumerate(complex_product(w[0], w[1], x[0], x[1], slot)):
                        total[comp] += (prod >> PROD_DROP) >> align
                for comp in range(2):
                    out[pair, slot, comp] = out_round(total[comp], shift)
                    peak = max(peak, sum_width(total[comp]))
                    top = max(top, total[comp] if total[comp] >= 0 else -total[comp] - 1)
            if coef_ok:
                if self.out_last[pair] is not None:
                    step = self.out_last[pair] << OUT_LEVEL_AVG
                    level = self.out_level[pair]
                    self.out_level[pair] = step if level is None else level + ((step - level) >> OUT_LEVEL_AVG)
                self.out_last[pair] = log_eighths(top, base) if top > 0 else None
                self.out_peak[pair] = (peak, base)
            else:
                self.out_peak[pair] = None
                self.out_last[pair] = None
                self.out_level[pair] = None
        return out, out_exp

    # UPDATE
    def sweep(self, epoch, tx, tx_exp, ctl, write=None, restore=None):
        """One block. tx[pair] is (64, 2) of transform outputs in slot order, tx_exp the
        transform exponents. ctl holds the per-block controls. write, if given, replaces the
        update (filter bank alone) and lists the words written back per slot. restore, if
        given, maps lanes to the words that the restore streams carry into this sweep."""
        tx_q = [np.array([[spec_round(int(v)) for v in row] for row in tx[pair]],
                         dtype=np.int64) for pair in range(PAIRS)]
        exp_q = [wrap_exp(tx_exp[pair] + SPEC_DROP) for pair in range(PAIRS)]
        result = {}

        restart = self.clear_pending or ctl.get("restart", False)
        self.clear_pending = False
        if restart:
            self.fill = 0
        active = active_lanes(ctl.get("rate_2g5", False), ctl["echo_parts"])

        word = self.fdl_word(tx_q)
        exps = self.fdl_exps(exp_q)
        coef_read = self.coef if self.coef is not None else \
            [[(0, 0)] * SLOTS for _ in range(LANES)]
        coef_ok = self.coef_swept
        out, out_exp = self.filter_output(word, exps, coef_read, active, coef_ok)
        if not coef_ok:
            out[:] = 0
        result["out"] = out
        result["out_exp"] = out_exp
        result["fdl"] = word
        result["fdl_exp"] = exps

        if write is not None:
            self.coef = write
        else:
            self.coef = self.update(epoch, word, exps, coef_read, active, ctl, restart, result,
                                    restore or {})
        self.coef_swept = True

        self.refresh_power(epoch, tx_q, exp_q, restart)
        result["recip"] = list(self.recip)

        self.history.insert(0, tx_q)
        del self.history[FDL_TAPS:]
        for pair in range(PAIRS):
            self.stored_exp[pair] = [exp_q[pair]] + self.stored_exp[pair][:-1]
        self.fill = min(self.fill + 1, FDL_TAPS - 1)
        result["coef"] = self.coef
        return result

    def adapting(self, ctl, active):
        flags = []
        for pair in range(PAIRS):
            for part in range(PARTS):
                enable = ctl["echo_adapt"] if part_is_echo(part) else ctl["next_adapt"]
                flags.append(active[pair * PARTS + part] and enable and not ctl["freeze"][pair])
        return flags

    def in_flight(self):
        mask = [False] * LANES
        for entry in self.flight:
            if entry is not None:
                mask[entry[0] * PARTS + entry[1]] = True
        return mask

    def update(self, epoch, word, exps, coef, active, ctl, restart, result, restore=None):
        adapting = self.adapting(ctl, active)
        if restart:
            self.serr = None
            self.flight = [None] * IN_FLIGHT
            self.armed = None
        flying = self.in_flight()

        # constraint launch and the next candidate
        launch = None
        if (self.candidate is not None and adapting[self.candidate] and not restart
                and not ctl.get("capture", False) and not flying[self.candidate]):
            launch = self.candidate
        if restart:
            self.search_from = 0
        elif launch is not None:
            self.search_from = (launch + 1) % LANES
        elif self.candidate is not None:
            self.search_from = self.candidate
        self.candidate = first_from(adapting, self.search_from)
        measured = self.measure

        block_delay = update_delay(ctl.get("rate_2g5", False))
        err_ok = self.serr is not None and self.serr[0] == (epoch - block_delay) % EPOCH_MOD
        serr_exp = self.serr[1] if self.serr is not None else [0] * PAIRS

        grad = {}
        for pair in range(PAIRS):
            for lane in range(GRAD_PER_PAIR):
                lane_a = pair * PARTS + grad_lane_part(lane, False)
                lane_b = pair * PARTS + grad_lane_part(lane, True)
                if adapting[lane_a] and adapting[lane_b]:
                    second = bool(epoch & 1)
                else:
                    second = adapting[lane_b]
                chosen = lane_b if second else lane_a
                enable = (adapting[chosen] and err_ok and not restart and not flying[chosen]
                          and chosen != launch)
                grad[(pair, lane)] = (second, enable)

        # merge of a constraint result that arrived before this sweep
        merge = None
        if self.armed is not None and not restart:
            merge = self.armed
            self.flight[merge["entry"]] = None
        self.armed = None

        if launch is not None:
            self.flight[epoch % IN_FLIGHT] = (launch // PARTS, launch % PARTS, epoch)
            shift = measured[1] if measured is not None and measured[0] == launch else 0
            result["con"] = {
                "pair": launch // PARTS,
                "part": launch % PARTS,
                "epoch": epoch,
                "shift": shift,
                "exp": CON_EXP - shift,
                "data": [(con_round(coef[launch][slot][0], shift),
                          con_round(coef[launch][slot][1], shift)) for slot in range(SLOTS)],
            }
        else:
            result["con"] = None

        new = [list(coef[lane]) for lane in range(LANES)]
        for pair in range(PAIRS):
            for lane in range(GRAD_PER_PAIR):
                second, enable = grad[(pair, lane)]
                merge_here = (merge is not None and merge["pair"] == pair
                              and part_grad_lane(merge["part"]) == lane)
                if merge_here:
                    second = merge["part"] == grad_lane_part(lane, True)
                part = grad_lane_part(lane, second)
                target = pair * PARTS + part
                if not (merge_here or enable):
                    continue
                if merge_here:
                    for slot in range(SLOTS):
                        c = merge["data"][slot]
                        w = coef[target][slot]
                        new[target][slot] = (sat(w[0] + correction(c[0], merge["exp"]), COEF_W),
                                             sat(w[1] + correction(c[1], merge["exp"]), COEF_W))
                    continue
                source = part_source(pair, part)
                delay = part_delay(part) + block_delay
                mu = ctl["mu_echo"] if part_is_echo(part) else ctl["mu_next"]
                shift = mu + SHIFT_BIAS - exps[source][delay] - serr_exp[pair]
                shift = min(max(shift, 0), 31)
                for slot in range(SLOTS):
                    x = word[source][delay][slot]
                    e = self.serr[2][pair][slot]
                    prods = grad_product(int(x[0]), int(x[1]), e[0], e[1], slot)
                    w = coef[target][slot]
                    new[target][slot] = (sat(w[0] + delta_round(prods[0], shift), COEF_W),
                                         sat(w[1] + delta_round(prods[1], shift), COEF_W))
        # A restored word replaces the merge and the gradient, and the clearing write wins.
        for lane, words in (restore or {}).items():
            new[lane] = list(words)
        for lane in range(LANES):
            if restart or not active[lane]:
                new[lane] = [(0, 0)] * SLOTS
        # The next launch is scaled by the words written for its candidate now.
        self.measure = None if self.candidate is None else (
            self.candidate, con_shift(new[self.candidate]))
        result["launch"] = launch
        result["merge"] = merge
        return new

    def refresh_power(self, epoch, tx_q, exp_q, restart):
        if restart:
            self.pow_init = [False] * PAIRS
        odd = epoch & 1
        for slot in range(SLOTS):
            bins = [slot] if slot else [64 if odd else 0]
            for b in bins:
                total = POW_FLOOR
                for pair in range(PAIRS):
                    if self.pow_init[pair]:
                        total += self.power[pair][b]
                self.recip[b] = reciprocal(total)
        self.passes_before = self.recip_passes
        self.recip_passes = min(self.recip_passes + 1, 2)
        pair = epoch % PAIRS
        for slot in range(SLOTS):
            re, im = int(tx_q[pair][slot][0]), int(tx_q[pair][slot][1])
            if slot == 0:
                updates = [(0, pow_scale(re * re, exp_q[pair])),
                           (64, pow_scale(im * im, exp_q[pair]))]
            else:
                updates = [(slot, pow_scale(re * re + im * im, exp_q[pair]))]
            for b, inst in updates:
                self.power[pair][b] = pow_smooth(self.power[pair][b], inst, self.pow_init[pair])
        self.pow_init[pair] = True

    def error_block(self, epoch, err, err_exp):
        """A scaled error block arriving during the latest sweep, after its reciprocal
        writes. Scaling starts once two passes have completed."""
        ready = self.passes_before >= 2
        data = []
        for pair in range(PAIRS):
            row = []
            for slot in range(SLOTS):
                if not ready:
                    row.append((0, 0))
                    continue
                m_re, l_re = self.recip[slot]
                m_im, l_im = self.recip[64] if slot == 0 else self.recip[slot]
                row.append((serr_round(int(err[pair][slot][0]), m_re, l_re),
                            serr_round(int(err[pair][slot][1]), m_im, l_im)))
            data.append(row)
        self.serr = (epoch % EPOCH_MOD, list(err_exp), data)

    def con_result(self, tag, data, exp):
        """A constraint result arriving on the return stream."""
        entry = self.flight[tag["epoch"] % IN_FLIGHT]
        if (tag["kind"] == "con_fft" and entry is not None
                and entry == (tag["pair"], tag["part"], tag["epoch"])):
            self.armed = {"pair": tag["pair"], "part": tag["part"],
                          "entry": tag["epoch"] % IN_FLIGHT, "exp": exp, "data": data}
            return True
        return False
