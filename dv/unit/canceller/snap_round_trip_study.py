#!/usr/bin/env python3
"""Cancellation lost in the snapshot round trip, per receive pair, path and partition.

The coefficients are the channel's echo and NEXT responses as the coefficient RAM holds them
(rounded spectra, test_canc_resolution.load_coefficients). Each active partition is captured
as the store does it (the capture IFFT taken as exact, then its 16-bit words), stored in one
record format, restored through the bit-true restore FFT of abt_xform with its fine output,
and merged into 20-bit coefficient words as the update does. The error of the restored words
against the held ones is given in dB under the pair's whole echo and NEXT, so a figure reads
as the cancellation that the round trip alone would leave.

Formats:
  record   one exponent per record, as before the row shifts
  rows     the row shifts of the store (rows 1 and 2 up to 3 bits, row 3 up to 1)
  ideal    every row scaled to its own peak with no limit, restored exactly
Stages of the record format:
  taps     the stored 12-bit taps restored exactly (no restore FFT step)
  nosum    the record format without the magnitude-sum limit
  fill     the record format with each record's peak at full scale (no power-of-two step),
           restored exactly
"""

import argparse
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "model"))
import abt_xform as ax  # noqa: E402
import canc_model as cm  # noqa: E402
import chain_vectors as cv  # noqa: E402
import floor_study as fs  # noqa: E402
import test_canc_resolution as res  # noqa: E402

TAPS = cv.SNAP_TAPS
ROW = cv.ROW_TAPS
WORD_MAX = (1 << 15) - 1


def spectrum_words(h):
    spectrum = np.fft.rfft(np.concatenate([h, np.zeros(TAPS)])) * 2**cm.COEF_FRAC
    return np.clip(np.round(spectrum.real), -(1 << 19), (1 << 19) - 1), np.clip(
        np.round(spectrum.imag), -(1 << 19), (1 << 19) - 1)


def energy(re, im):
    """Time-domain energy of a real 128-point spectrum given by its bins 0 to 64."""
    power = re**2 + im**2
    return (power[0] + power[64] + 2 * np.sum(power[1:64])) / 128


def store(value, width, shape, sum_limit=True):
    """Restore stream words of a stored record (taps * 16 >> row shift) and its exponent."""
    words = np.round(value * 2.0 ** (cv.CAP_WIDTH_OFFSET + 4 - width))
    total = int(np.sum(np.abs(words)))
    limit = max(0, cv.SUM_LIMIT_W - total.bit_length()) if sum_limit else 15
    shift = min(16 - cv.signed_width(words), width, limit)
    stream = np.zeros(TAPS)
    for row in range(TAPS // ROW):
        taps = slice(ROW * row, ROW * (row + 1))
        if shape == "rows":
            extra = min(16 - cv.signed_width(words[taps]) - shift, cv.ROW_SHIFT_MAX[row])
        elif shape == "ideal":
            extra = 16 - cv.signed_width(words[taps]) - shift
        else:
            extra = 0
        scale = 2.0 ** (shift + extra - 4)
        if shape == "fill":
            scale = 2047 / max(1.0, np.max(np.abs(words)))
        stored = np.clip(np.floor(words[taps] * scale + 0.5), -2048, 2047)
        stream[taps] = stored / scale * 2.0**shift
    return stream, width - 12 - shift


def restore(stream, exponent, exact):
    """Coefficient words written by the restore of the stream words, bit-true unless exact."""
    if exact:
        return spectrum_words(stream * 2.0 ** (exponent - 20))
    points = np.concatenate([stream, np.zeros(TAPS)]).astype(np.int64)
    re, im, _ = ax.forward_int(points[0::2], points[1::2], 0, fine=True)
    bins_re = np.zeros(65)
    bins_im = np.zeros(65)
    bins_re[ax.SLOT_BIN[1:]] = re[1:]
    bins_im[ax.SLOT_BIN[1:]] = im[1:]
    bins_re[0] = re[0]
    bins_re[64] = im[0]
    scale = 2.0 ** (exponent + 2)
    return (np.clip(np.floor(bins_re * scale + 0.5), -(1 << 19), (1 << 19) - 1),
            np.clip(np.floor(bins_im * scale + 0.5), -(1 << 19), (1 << 19) - 1))


def partition_error(h, shape):
    held_re, held_im = spectrum_words(h)
    held = np.fft.irfft((held_re + 1j * held_im) / 2**cm.COEF_FRAC, 2 * TAPS)[:TAPS]
    peak = np.max(np.abs(np.concatenate([held_re, held_im])))
    width = cv.signed_width([peak, -peak])
    kind = {"taps": "record", "nosum": "record"}.get(shape, shape)
    stream, exponent = store(held, width, kind, sum_limit=shape != "nosum")
    got_re, got_im = restore(stream, exponent, exact=shape in ("taps", "fill", "ideal"))
    return energy(got_re - held_re, got_im - held_im) / 4.0**cm.COEF_FRAC


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--channel", default="short10m")
    parser.add_argument("--rate", default="5g", choices=["5g", "2g5"])
    parser.add_argument("--echo-parts", type=int, default=7)
    args = parser.parse_args()

    echo, cross = fs.load_channel(args.channel, args.rate)
    echo_parts = args.echo_parts if args.rate == "5g" else (args.echo_parts + 1) // 2
    shapes = ["record", "taps", "nosum", "fill", "rows", "ideal"]
    print(f"{args.channel} {args.rate}, {echo_parts} echo partitions: dB under echo and NEXT")
    print("pair path    part " + " ".join(f"{s:>7s}" for s in shapes))
    for pair in range(cm.PAIRS):
        paths = [("echo", echo[pair], echo_parts)]
        others = [source for source in range(cm.PAIRS) if source != pair]
        for rank, source in enumerate(others):
            paths.append((f"next{source}", cross[pair, rank], cross.shape[2] // TAPS))
        total = sum(np.sum(response**2) for _, response, _ in paths)
        sums = {shape: 0.0 for shape in shapes}
        for name, response, count in paths:
            for part in range(count):
                h = response[TAPS * part:TAPS * (part + 1)]
                errors = {shape: partition_error(h, shape) for shape in shapes}
                for shape in shapes:
                    sums[shape] += errors[shape]
                line = " ".join(f"{10 * np.log10(total / max(errors[s], 1e-30)):7.1f}"
                                for s in shapes)
                print(f"{pair:4d} {name:7s} {part:4d} {line}")
        line = " ".join(f"{10 * np.log10(total / sums[s]):7.1f}" for s in shapes)
        print(f"{pair:4d} all          {line}")


if __name__ == "__main__":
    main()
