#!/usr/bin/env python3
"""Stimulus and expected values of the whole-canceller bench (tb_canc_chain).

conv: the 100 m channel's echo and NEXT responses are loaded as coefficients, and the
cancelled output must equal 16 (rx - y), where y is the linear convolution of the DAC codes
with the taps that the coefficients hold.
train: echo and NEXT training from zero on the 100 m or the 10 m channel, with the cancellation
of the bench's model of the same algorithm (test_canc_convergence.train_on) as the reference.
The noiseless crosstalk goes out as well, so that the cancellation is also measured against
the echo and NEXT alone, without the ADC rounding that no canceller can remove.
data: tracking in data mode from coefficients at 0.9 of the channel's responses, with the slicer
error of a silent partner (the FFE output of the residual) as the error. The FFE is either
-0.6, 1, -0.6 about its main tap (gain -0.2 at DC) or a 0.6-symbol fractional delay, whose
phase passes 90 degrees only above bin 53. The residual in the band where the phase passes 90
degrees must converge, and the model is also run without the rotation to show that it
diverges there.
snap: random 64-tap responses are loaded as coefficients, captured into the snapshot store
and restored. The model gives the 12-bit taps of the capture, and (with --restore) the
coefficients that the restore of the captured taps must write.
"""

import argparse
import pathlib
import re
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import canc_model as cm  # noqa: E402
import gen_vectors as gv  # noqa: E402
import test_canc_convergence as conv  # noqa: E402
import test_canc_resolution as res  # noqa: E402

ADC_MAX = (1 << 11) - 1
R_FRAC = 4  # r is s11.4
DAC_W = 10
LOAD_SWEEP = 3  # sweep whose coefficient writes the bench replaces
TX_EXP = 1  # exponent of every TX spectrum from the transform unit
STEP_SHIFT = 2  # training step in ADC LSB units, as in the model
SETTLE_DB = 16  # blocks averaged for a cancellation figure
SNAP_TAPS = 64
DATA_STEP_SHIFT = 3  # the step times the FFE's peak gain of 2.2 must stay below shift 2
DATA_LOAD_SCALE = 0.9  # loaded responses against the channel's
DATA_RISE_DB = 6.0  # least rise of the band cancellation that counts as converging
FFE_FRAC = 14
FFE_TAPS = 32
_RXEQ_PKG = HERE.parents[2] / "rtl" / "rxeq" / "abt_rxeq_pkg.sv"
FFE_MAIN = int(re.search(r"FFE_MAIN\s*=\s*(\d+)", _RXEQ_PKG.read_text()).group(1))
TAP_W = 12
CAP_WIDTH_OFFSET = 28  # tap = h * 2^(28 - w), w the peak width of the captured coefficients
SUM_LIMIT_W = 19  # a record's shifted words sum to less than 2^19 in magnitude
ROW_TAPS = 16
ROW_SHIFT_MAX = (0, 3, 3, 1)  # shift of each row beyond its record's


def slot_bins():
    """Bin carried by each slot of the transform's stream order (slot 0 also has bin 64)."""
    bins = [0, 32]
    for period in range(1, 32):
        if period < 16:
            bins += [32 - 2 * period, 32 + 2 * period]
        else:
            bins += [2 * (period - 16) + 1, 63 - 2 * (period - 16)]
    return bins


def write_hex(path, values, digits):
    mask = (1 << (4 * digits)) - 1
    path.write_text("".join(f"{int(v) & mask:0{digits}x}\n" for v in values))


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def held_convolution(tx, held, active):
    """Estimate of every pair from the first 64 held taps of each active partition."""
    length = tx.shape[1]
    out = np.zeros((cm.PAIRS, length))
    for pair in range(cm.PAIRS):
        for part in range(cm.PARTS):
            if not active[pair * cm.PARTS + part]:
                continue
            response = np.concatenate([np.zeros(64 * cm.part_delay(part)), held[pair, part, :64]])
            out[pair] += np.convolve(tx[cm.part_source(pair, part)], response)[:length]
    return out


def conv_scenario(rate, blocks, rng, folder):
    taps, active = res.channel_taps(rate)
    coef, held = res.load_coefficients(taps)
    tx = rng.integers(-512, 512, (cm.PAIRS, blocks * 64))
    echo, cross = conv.channel(rate)
    rx = np.clip(np.round(conv.crosstalk(tx.astype(float), echo, cross)), -ADC_MAX - 1, ADC_MAX)
    wanted = np.round((rx - held_convolution(tx.astype(float), held, active)) * 2**R_FRAC)
    # The coefficient RAM is addressed by stream slot, and coef is indexed by bin.
    stream = [[coef[lane][b] for b in slot_bins()] for lane in range(cm.LANES)]
    write_hex(folder / "coef.hex", [gv.coef_word(stream, slot) for slot in range(cm.SLOTS)], 560)
    write_hex(folder / "expect.hex", [pack(wanted[:, k], 16) for k in range(tx.shape[1])], 16)
    return tx, rx, {"load_sweep": LOAD_SWEEP, "check_from": LOAD_SWEEP + 4}


def parse_gears(text):
    """Step changes as 'block:shift/block:shift', shifts in ADC LSB units."""
    if not text:
        return []
    return [tuple(int(v) for v in gear.split(":")) for gear in text.split("/")]


def train_scenario(rate, blocks, rng, folder, channel="ref100m", gears=(), target_db=None):
    tx = (rng.integers(0, 16, size=(cm.PAIRS, blocks * 64)) * 2 - 15) * 32
    echo, cross = conv.channel(rate, channel)
    xtalk = conv.crosstalk(tx.astype(float), echo, cross)
    rx = np.clip(np.round(xtalk), -ADC_MAX - 1, ADC_MAX)
    # A constraint result reaches the sweep 5 blocks after its launch at 5G and 3 at 2.5G.
    history, history_xt = conv.train_on(tx, rx, blocks, STEP_SHIFT, rate_2g5=rate == "2g5",
                                        tx_exp=TX_EXP, con_delay=5 if rate == "5g" else 3,
                                        gears=gears, xtalk=xtalk)
    final = float(np.mean(history[-SETTLE_DB:]))
    final_xt = float(np.mean(history_xt[-SETTLE_DB:]))
    (folder / "model_db.txt").write_text(
        "".join(f"{v:.2f} {w:.2f}\n" for v, w in zip(history, history_xt)))
    print(f"model cancellation over the last {SETTLE_DB} blocks: {final:.1f} dB, "
          f"{final_xt:.1f} dB of the echo and NEXT")
    clean = np.clip(np.round(xtalk * 2**R_FRAC), -(1 << 15), (1 << 15) - 1)
    write_hex(folder / "expect.hex", [pack(clean[:, k], 16) for k in range(tx.shape[1])], 16)
    params = {"model_db_x100": int(round(100 * final)),
              "model_echo_db_x100": int(round(100 * final_xt)),
              "step_shift": STEP_SHIFT + R_FRAC, "gears": len(gears)}
    for index, (block, shift) in enumerate(gears):
        params[f"gear{index}_block"] = block
        params[f"gear{index}_shift"] = shift + R_FRAC
    if target_db is not None:
        params["target_db_x100"] = int(round(100 * target_db))
    return tx, rx, params


def ffe_taps(shape):
    """s1.14 FFE taps of every pair about FFE_MAIN, and the 64-point DFT bins in which the
    FFE phase passes 90 degrees."""
    taps = np.zeros(FFE_TAPS)
    if shape == "dc":
        taps[FFE_MAIN - 1:FFE_MAIN + 2] = [-0.6, 1.0, -0.6]
        band = (0, 1)
    else:
        offset = np.arange(FFE_TAPS) - FFE_MAIN - 0.6
        window = np.where(np.abs(offset) < 20, np.cos(np.pi * offset / 40) ** 2, 0.0)
        taps = np.sinc(offset) * window
        band = (27, 32)
    fixed = np.round(taps * 2**FFE_FRAC).astype(np.int64)
    return np.tile(fixed, (cm.PAIRS, 1)), band


def expected_quadrants(fixed):
    """Quadrant of each slot, then of bin 64, from numpy.angle; 0xF where the FFE's gain is
    below 0.05 or its phase within 2 degrees of a quadrant boundary."""
    shifted = np.zeros(128)
    for index, tap in enumerate(fixed / 2**FFE_FRAC):
        shifted[(index - FFE_MAIN) % 128] = tap
    response = np.fft.rfft(shifted)
    quads = conv.ffe_quadrants(fixed / 2**FFE_FRAC, FFE_MAIN)
    degrees = np.degrees(np.angle(response))
    unsure = (np.abs(response) < 0.05) | (np.abs(np.mod(degrees, 90.0) - 45.0) < 2.0)
    values = np.where(unsure, 0xF, quads)
    return [int(values[b]) for b in slot_bins()] + [int(values[64])]


def band_db(band_left, band_xt, blocks):
    return 10 * np.log10(np.sum(band_xt[blocks]) / max(np.sum(band_left[blocks]), 1e-30))


def data_scenario(rate, blocks, rng, folder, shape):
    tx = (rng.integers(0, 16, size=(cm.PAIRS, blocks * 64)) * 2 - 15) * 32
    echo, cross = conv.channel(rate)
    xtalk = conv.crosstalk(tx.astype(float), echo, cross)
    rx = np.clip(np.round(xtalk), -ADC_MAX - 1, ADC_MAX)
    taps, active = res.channel_taps(rate)
    coef, _ = res.load_coefficients(taps * DATA_LOAD_SCALE)
    fixed, band = ffe_taps(shape)
    ffe = (fixed / 2**FFE_FRAC, FFE_MAIN)
    # The figures start at block 1, and the bench's start window at block LOAD_SWEEP + 4.
    start = slice(LOAD_SWEEP + 3, LOAD_SWEEP + 3 + SETTLE_DB)
    final = slice(-SETTLE_DB, None)
    figures = {}
    for rotate in (True, False):
        history, history_xt, band_left, band_xt = conv.train_on(
            tx, rx, blocks, DATA_STEP_SHIFT, rate_2g5=rate == "2g5", tx_exp=TX_EXP,
            con_delay=5 if rate == "5g" else 3, xtalk=xtalk, ffe=ffe, rotate=rotate,
            load=(LOAD_SWEEP, coef), band=band)
        figures[rotate] = (float(np.mean(history[final])), float(np.mean(history_xt[final])),
                           band_db(band_left, band_xt, start), band_db(band_left, band_xt, final))
        print(f"model {'with' if rotate else 'without'} rotation: {figures[rotate][1]:.1f} dB of "
              f"the echo and NEXT, band {band[0]}..{band[1]} from {figures[rotate][2]:.1f} dB to "
              f"{figures[rotate][3]:.1f} dB")
    # The case must need the rotation: it converges with it and diverges without.
    assert figures[True][3] >= figures[True][2] + DATA_RISE_DB, "model does not converge"
    assert figures[False][3] < figures[False][2], "model converges without the rotation"
    stream = [[coef[lane][b] for b in slot_bins()] for lane in range(cm.LANES)]
    write_hex(folder / "coef.hex", [gv.coef_word(stream, slot) for slot in range(cm.SLOTS)], 560)
    clean = np.clip(np.round(xtalk * 2**R_FRAC), -(1 << 15), (1 << 15) - 1)
    write_hex(folder / "expect.hex", [pack(clean[:, k], 16) for k in range(tx.shape[1])], 16)
    write_hex(folder / "ffe.hex", [pack(fixed[pair], 16) for pair in range(cm.PAIRS)], 128)
    write_hex(folder / "quad_expect.hex",
              [q for pair in range(cm.PAIRS) for q in expected_quadrants(fixed[pair])], 1)
    return tx, rx, {"load_sweep": LOAD_SWEEP, "check_from": LOAD_SWEEP + 4,
                    "step_shift": DATA_STEP_SHIFT + R_FRAC,
                    "model_db_x100": int(round(100 * figures[True][0])),
                    "model_echo_db_x100": int(round(100 * figures[True][1])),
                    "model_band_db_x100": int(round(100 * figures[True][3])),
                    "band_lo": band[0], "band_hi": band[1],
                    "rise_db_x100": int(round(100 * DATA_RISE_DB))}


def signed_width(values):
    """Smallest two's-complement width that holds every value."""
    values = np.asarray(values, dtype=np.int64)
    width = 1
    while values.max() >= (1 << (width - 1)) or values.min() < -(1 << (width - 1)):
        width += 1
    return width


def snap_echo_parts(rate, parts=None):
    # Six echo partitions at 5G leave two inactive per pair. At 2.5G all four are used.
    if parts is not None:
        return parts
    return 6 if rate == "5g" else 8


def row_widths(words):
    return [signed_width(words[ROW_TAPS * row:ROW_TAPS * (row + 1)])
            for row in range(len(ROW_SHIFT_MAX))]


def snap_taps(rng, active):
    """Random responses of 64 taps whose coefficient peaks, and the peak and magnitude sum of
    whose capture words and the peak of each row, sit clear of a width boundary."""
    taps = np.zeros((cm.PAIRS, cm.PARTS, SNAP_TAPS))
    widths = np.zeros(cm.LANES, dtype=int)
    for lane in range(cm.LANES):
        if not active[lane]:
            continue
        while True:
            scale = 2.0 ** rng.uniform(-9, -1.5)
            envelope = np.exp(-np.arange(SNAP_TAPS) / rng.uniform(4, 40))
            h = rng.standard_normal(SNAP_TAPS) * envelope * scale
            spectrum = np.fft.rfft(np.concatenate([h, np.zeros(SNAP_TAPS)]))
            if np.max(np.abs(spectrum)) > 3.0:
                continue
            parts = np.concatenate([spectrum.real, spectrum.imag]) * 2**cm.COEF_FRAC
            low = signed_width(np.round(parts * 0.97))
            high = signed_width(np.round(parts * 1.03))
            words = h * 2.0 ** (CAP_WIDTH_OFFSET + 4 - high)
            words_low = signed_width(np.round(words * 0.97))
            words_high = signed_width(np.round(words * 1.03))
            sum_low = int(np.sum(np.abs(np.round(words * 0.97)))).bit_length()
            sum_high = int(np.sum(np.abs(np.round(words * 1.03)))).bit_length()
            rows_low = row_widths(np.round(words * 0.97))
            rows_high = row_widths(np.round(words * 1.03))
            if low == high and words_low == words_high and sum_low == sum_high and \
                    rows_low == rows_high:
                taps[lane // cm.PARTS, lane % cm.PARTS] = h
                widths[lane] = high
                break
    return taps, widths


def capture_taps(held, widths, active):
    """12-bit taps, record exponents and row shifts the capture must store, half-up rounding.

    A record is shifted left by the most that keeps its 16-bit words in range and their
    magnitude sum under 2^19, with its exponent w - 12 - shift held at -12 or above. Each row
    is shifted further by the most that keeps its own words in range, up to its row limit."""
    expect = np.zeros((cm.LANES, SNAP_TAPS), dtype=np.int64)
    exps = np.zeros(cm.LANES, dtype=int)
    extras = np.zeros((cm.LANES, len(ROW_SHIFT_MAX)), dtype=int)
    for lane in range(cm.LANES):
        if active[lane]:
            value = held[lane // cm.PARTS, lane % cm.PARTS, :SNAP_TAPS]
            words = np.round(value * 2.0 ** (CAP_WIDTH_OFFSET + 4 - widths[lane]))
            total = int(np.sum(np.abs(words)))
            shift = min(16 - signed_width(words), widths[lane], max(0, SUM_LIMIT_W - total.bit_length()))
            for row, width in enumerate(row_widths(words)):
                extra = min(16 - width - shift, ROW_SHIFT_MAX[row])
                taps = slice(ROW_TAPS * row, ROW_TAPS * (row + 1))
                scaled = np.floor(value[taps] * 2.0 ** (CAP_WIDTH_OFFSET - widths[lane] + shift + extra) + 0.5)
                expect[lane, taps] = np.clip(scaled, -(1 << (TAP_W - 1)), (1 << (TAP_W - 1)) - 1)
                extras[lane, row] = extra
            exps[lane] = widths[lane] - 12 - shift
    return expect, exps, extras


def record_line(exp, extras, taps):
    """Exponent byte, row shifts (two bits each, row 3 first) and the taps, last tap first."""
    word = int(exp) & 0xFF
    for extra in extras[::-1]:
        word = (word << 2) | int(extra)
    for tap in taps:
        word = (word << TAP_W) | (int(tap) & ((1 << TAP_W) - 1))
    return word


def snap_scenario(rate, blocks, rng, folder, parts=None):
    active = cm.active_lanes(rate == "2g5", snap_echo_parts(rate, parts))
    taps, widths = snap_taps(rng, active)
    coef, held = res.load_coefficients(taps)
    expect, exps, extras = capture_taps(held, widths, active)
    stream = [[coef[lane][b] for b in slot_bins()] for lane in range(cm.LANES)]
    write_hex(folder / "coef.hex", [gv.coef_word(stream, slot) for slot in range(cm.SLOTS)], 560)
    write_hex(folder / "cap_expect.hex",
              [record_line(exps[lane], extras[lane], expect[lane][::-1]) for lane in range(cm.LANES)],
              196)
    length = blocks * 64
    zeros = np.zeros((cm.PAIRS, length), dtype=np.int64)
    return zeros, zeros, {"load_sweep": LOAD_SWEEP, "echo_parts": snap_echo_parts(rate, parts)}


def restore_model(source, folder):
    """Coefficients written by the restore of the captured records in source."""
    coef = [[(0, 0)] * cm.SLOTS for _ in range(cm.LANES)]
    for lane, line in enumerate(pathlib.Path(source).read_text().split()):
        word = int(line, 16)
        exp = (word >> (SNAP_TAPS * TAP_W + 8)) & 0xFF
        exp = exp - 256 if exp >= 128 else exp
        taps = []
        for t in range(SNAP_TAPS):
            tap = (word >> (TAP_W * t)) & ((1 << TAP_W) - 1)
            extra = (word >> (SNAP_TAPS * TAP_W + 2 * (t // ROW_TAPS))) & 3
            tap = tap - (1 << TAP_W) if tap >= (1 << (TAP_W - 1)) else tap
            taps.append(tap * 2.0 ** -extra)
        h = np.array(taps, dtype=float) * 2.0 ** (exp - cm.CON_EXP_BIAS)
        spectrum = np.fft.rfft(np.concatenate([h, np.zeros(SNAP_TAPS)])) * 2**cm.COEF_FRAC
        re = np.clip(np.floor(spectrum.real + 0.5), -(1 << 19), (1 << 19) - 1).astype(int)
        im = np.clip(np.floor(spectrum.imag + 0.5), -(1 << 19), (1 << 19) - 1).astype(int)
        bins = slot_bins()
        coef[lane] = [(int(re[0]), int(re[64]))] + [
            (int(re[bins[slot]]), int(im[bins[slot]])) for slot in range(1, cm.SLOTS)]
    write_hex(folder / "restore_expect.hex",
              [gv.coef_word(coef, slot) for slot in range(cm.SLOTS)], 560)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", choices=["conv", "train", "snap", "data"], required=True)
    parser.add_argument("--rate", choices=["5g", "2g5"], default="5g")
    parser.add_argument("--blocks", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--restore", help="captured records, one lane a line")
    parser.add_argument("--channel", choices=["ref100m", "short10m"], default="ref100m")
    parser.add_argument("--gears", default="", help="train: step shifts as block:shift/...")
    parser.add_argument("--target-db", type=float, help="train: least echo and NEXT cancellation")
    parser.add_argument("--ffe", choices=["dc", "edge"], default="dc", help="data: FFE shape")
    parser.add_argument("--snap-parts", type=int, choices=range(1, 9),
                        help="snap: echo partitions, 6 at 5G and 8 at 2.5G by default")
    args = parser.parse_args()

    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    if args.restore:
        restore_model(args.restore, folder)
        return
    rng = np.random.default_rng(args.seed)
    if args.scenario == "train":
        tx, rx, params = train_scenario(args.rate, args.blocks, rng, folder, args.channel,
                                        parse_gears(args.gears), args.target_db)
    elif args.scenario == "data":
        tx, rx, params = data_scenario(args.rate, args.blocks, rng, folder, args.ffe)
    elif args.scenario == "snap":
        tx, rx, params = snap_scenario(args.rate, args.blocks, rng, folder, args.snap_parts)
    else:
        tx, rx, params = conv_scenario(args.rate, args.blocks, rng, folder)
    write_hex(folder / "tx.hex", [pack(tx[:, k], DAC_W) for k in range(tx.shape[1])], 10)
    write_hex(folder / "rx.hex", [pack(rx[:, k], 12) for k in range(rx.shape[1])], 12)
    params.update({"blocks": args.blocks, "rate_2g5": int(args.rate == "2g5"),
                   "settle_db": SETTLE_DB})
    (folder / "params.txt").write_text("".join(f"{key} {value}\n" for key, value in params.items()))


if __name__ == "__main__":
    main()
