#!/usr/bin/env python3
"""Stimulus and numpy.fft expectations for the transform unit bench at 5G.

The stimulus is given per block. The bench plays it at fixed block phases and
compares every output block with the records written here, in order per port
and lane.
"""

import argparse
from pathlib import Path

import numpy as np

from xform_vectors import (FULL, SLOTS, SLOT_BIN, forward_expect, inverse_expect)

PAIRS = 4
RES_STREAMS = 8
NORMAL_BLOCKS = 14
RESTORE_STATE = NORMAL_BLOCKS + 1  # first block in RESTORE, which lasts to the end
IGNORED_FIRST = NORMAL_BLOCKS + 2  # output spectra and errors that RESTORE must drop
IGNORED_BLOCKS = 4
RESTORE_FIRST = NORMAL_BLOCKS + 3
RESTORE_BLOCKS = 2
TOTAL_BLOCKS = RESTORE_FIRST + RESTORE_BLOCKS + 4
# Both capture paths run in the block after the restore, once path 13 has drained the last
# constraint. The second capture reaches path 13 seven cycles after the first, as from the update.
CAPTURE_BOTH = RESTORE_FIRST + RESTORE_BLOCKS
EPOCH0 = 11  # epoch of block 0, so the 4-bit tags wrap during the run
DAC_MAX = 511
OUT_LIMIT = (1 << 17) - 32  # largest output spectrum component of the filter bank
PORT_TX, PORT_ECHO, PORT_ERR, PORT_CON, PORT_CAP, PORT_RES = range(6)
KIND_TX, KIND_OUT, KIND_ERR, KIND_CON_IFFT, KIND_CON_FFT, KIND_CAP, KIND_RES = 1, 2, 3, 4, 5, 6, 7


def spare_bits(samples):
    """Sign bits beyond the first that every 16-bit sample has, 0..15."""
    spread = 0
    for value in samples:
        spread |= (int(value) ^ (-1 if value < 0 else 0)) & 0x7FFF
    return 15 - spread.bit_length()


def random_spectrum(rng, scale):
    words = (rng.integers(-scale, scale + 1, SLOTS) + 1j * rng.integers(-scale, scale + 1, SLOTS))
    return words


def constrained_spectrum(rng):
    """Slots of the spectrum of 64 random taps followed by 64 zeros."""
    taps = np.concatenate([rng.integers(-200, 201, 64), np.zeros(64)])
    spectrum = np.fft.rfft(taps)
    slots = np.empty(SLOTS, dtype=complex)
    slots[0] = np.round(spectrum[0].real) + 1j * np.round(spectrum[64].real)
    for slot in range(1, SLOTS):
        value = spectrum[SLOT_BIN[slot]]
        slots[slot] = np.round(value.real) + 1j * np.round(value.imag)
    return slots


def time_points(slots, exp_in, flip, fine=False):
    """Inverse points. A fine job keeps two more bits, clipped to the 16-bit stream."""
    points, exp_out = inverse_expect(slots, exp_in, flip)
    if fine:
        points = (np.clip(points.real * 4, -FULL - 1, FULL)
                  + 1j * np.clip(points.imag * 4, -FULL - 1, FULL))
        exp_out -= 2
    return points, exp_out


def restore_expect(samples, exp_in):
    """Restore FFT output, which keeps two more bits, clipped to the 16-bit stream."""
    values, exp_out = forward_expect(samples, exp_in)
    values = (np.clip(values.real * 4, -FULL - 1, FULL)
              + 1j * np.clip(values.imag * 4, -FULL - 1, FULL))
    return values, exp_out - 2


class Plan:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.capture_rng = np.random.default_rng(seed + 7919)  # keeps the other draws unchanged
        self.stim = []
        self.records = []

    def record(self, port, lane, epoch, kind, exp, values):
        self.records.append((port, lane, epoch & 15, kind, exp, values))

    def build(self):
        rng = self.rng
        codes = rng.integers(-DAC_MAX - 1, DAC_MAX + 1, (TOTAL_BLOCKS, PAIRS, 64))
        codes[3] = DAC_MAX  # full-scale DC block
        codes[4, :, 1::2] = -DAC_MAX - 1  # half of a Nyquist block
        codes[4, :, 0::2] = DAC_MAX
        spread_prev = [None] * PAIRS
        for block in range(TOTAL_BLOCKS):
            epoch = EPOCH0 + block
            entry = {"codes": codes[block], "restore": int(block >= RESTORE_STATE)}

            # TX FFT of every block, over the previous block and this one
            for pair in range(PAIRS):
                previous = codes[block - 1, pair] if block > 0 else np.zeros(64, dtype=int)
                window = np.concatenate([previous, codes[block, pair]]) * 64
                values, exp_out = forward_expect(window, -6)
                self.record(PORT_TX, pair, epoch, KIND_TX, exp_out, values)

            # error blocks
            if block < NORMAL_BLOCKS:
                scale = [1, 40, 300, 30000, 3000, 0, 20000, 5, 2000, 32767, 100, 8000, 60, 1000]
                errors = rng.integers(-scale[block], scale[block] + 1, (PAIRS, 64))
                if block == 9:
                    errors[:, ::3] = -32768
                err_epoch = (epoch + 5) & 15
                entry["err"] = errors
                entry["err_epoch"] = err_epoch
                for pair in range(PAIRS):
                    spare = 0 if spread_prev[pair] is None else spread_prev[pair]
                    shift = max(spare - 1, 0)
                    entered = np.clip(errors[pair].astype(np.int64) * (1 << shift), -FULL - 1, FULL)
                    window = np.concatenate([np.zeros(64, dtype=np.int64), entered])
                    values, exp_out = forward_expect(window, -shift)
                    self.record(PORT_ERR, pair, err_epoch, KIND_ERR, exp_out, values)
                    spread_prev[pair] = spare_bits(errors[pair])

                # output spectra
                out = []
                for pair in range(PAIRS):
                    scale = [OUT_LIMIT, FULL, 3000, 100][(block + pair) % 4]
                    slots = random_spectrum(rng, scale)
                    if block == 5 and pair == 1:
                        # every component at +-OUT_LIMIT, the largest merge results
                        slots = OUT_LIMIT * (np.sign(slots.real + 0.5) + 1j * np.sign(slots.imag + 0.5))
                    exp_in = int(rng.integers(-8, 8))
                    out.append((exp_in, slots))
                    points, exp_out = time_points(slots, exp_in, True, fine=True)
                    self.record(PORT_ECHO, pair, epoch, KIND_OUT, exp_out, points[:32])
                entry["out"] = out

                # constraint or capture on path 12
                if block % 3 != 2:
                    slots = random_spectrum(rng, [FULL, 2000][block % 2])
                    exp_in = int(rng.integers(-8, 7))
                    if block % 6 == 3:
                        # a constrained partition: the tail holds only rounding residue,
                        # so the turnaround scales it up as far as the exponent allows
                        slots = constrained_spectrum(rng)
                        exp_in = -8 if block % 12 == 3 else 4
                    part = int(rng.integers(0, 14))
                    pair = int(rng.integers(0, 4))
                    tag_epoch = (epoch + 9) & 15
                    if block % 3 == 0:
                        entry["con"] = (exp_in, slots, pair, part, tag_epoch)
                        taps, _ = time_points(slots, exp_in, False)
                        samples = np.empty(128)
                        samples[0::2] = taps.real
                        samples[1::2] = taps.imag
                        samples[:64] = 0.0
                        spectrum = np.fft.fft(samples)
                        values = np.empty(SLOTS, dtype=complex)
                        values[0] = spectrum[0].real + 1j * spectrum[64].real
                        for slot in range(1, SLOTS):
                            values[slot] = spectrum[SLOT_BIN[slot]]
                        # taps carry exp_in + 1, the forward adds 7
                        values = values * 2.0 ** -7
                        self.record(PORT_CON, 0, tag_epoch, KIND_CON_FFT, exp_in + 8, values)
                    else:
                        entry["cap"] = (exp_in, slots, pair, part, tag_epoch)
                        taps, exp_out = time_points(slots, exp_in, False)
                        self.record(PORT_CAP, 0, tag_epoch, KIND_CAP, exp_out, taps[:32])

            # a capture on each path, recorded on lanes 0 and 1 of the capture port
            if block == CAPTURE_BOTH:
                for key, lane in (("cap", 0), ("cap2", 1)):
                    slots = random_spectrum(self.capture_rng, [FULL, 2000][lane])
                    exp_in = int(self.capture_rng.integers(-8, 7))
                    part = int(self.capture_rng.integers(0, 14))
                    pair = int(self.capture_rng.integers(0, 4))
                    tag_epoch = (epoch + 9 + 4 * lane) & 15
                    entry[key] = (exp_in, slots, pair, part, tag_epoch)
                    taps, exp_out = time_points(slots, exp_in, False)
                    self.record(PORT_CAP, lane, tag_epoch, KIND_CAP, exp_out, taps[:32])

            # streams that the unit must drop in RESTORE, with no expected output
            if IGNORED_FIRST <= block < IGNORED_FIRST + IGNORED_BLOCKS:
                entry["err"] = rng.integers(-FULL - 1, FULL + 1, (PAIRS, 64))
                entry["err_epoch"] = (epoch + 5) & 15
                entry["out"] = [(0, random_spectrum(rng, FULL)) for _ in range(PAIRS)]

            # restore
            if RESTORE_FIRST <= block < RESTORE_FIRST + RESTORE_BLOCKS:
                res = []
                for stream in range(RES_STREAMS):
                    scale = [FULL, 500][stream % 2]
                    points = rng.integers(-scale - 1, scale + 1, 32) + 1j * rng.integers(-scale - 1, scale + 1, 32)
                    exp_in = int(rng.integers(-8, 8))
                    tag_epoch = (epoch + stream) & 15
                    res.append((exp_in, points, tag_epoch))
                    samples = np.zeros(128, dtype=np.int64)
                    samples[0:64:2] = points.real
                    samples[1:64:2] = points.imag
                    values, exp_out = restore_expect(samples, exp_in)
                    self.record(PORT_RES, stream, tag_epoch, KIND_RES, exp_out, values)
                entry["res"] = res
            self.stim.append(entry)

    def write(self, stim_path, expect_path):
        lines = [f"blocks {TOTAL_BLOCKS} {EPOCH0}"]
        for block, entry in enumerate(self.stim):
            flags = [int("err" in entry), int("out" in entry), int("con" in entry),
                     int("cap" in entry), int("res" in entry), entry["restore"],
                     int("cap2" in entry)]
            lines.append("block " + " ".join(str(flag) for flag in flags))
            for pair in range(PAIRS):
                lines.append(" ".join(str(int(v)) for v in entry["codes"][pair]))
            if "err" in entry:
                lines.append(f"{entry['err_epoch']}")
                for pair in range(PAIRS):
                    lines.append(" ".join(str(int(v)) for v in entry["err"][pair]))
            if "out" in entry:
                for exp_in, slots in entry["out"]:
                    lines.append(f"{exp_in} " + " ".join(f"{int(v.real)} {int(v.imag)}" for v in slots))
            for key in ("con", "cap", "cap2"):
                if key in entry:
                    exp_in, slots, pair, part, tag_epoch = entry[key]
                    lines.append(f"{exp_in} {pair} {part} {tag_epoch} "
                                 + " ".join(f"{int(v.real)} {int(v.imag)}" for v in slots))
            if "res" in entry:
                for exp_in, points, tag_epoch in entry["res"]:
                    lines.append(f"{exp_in} {tag_epoch} "
                                 + " ".join(f"{int(v.real)} {int(v.imag)}" for v in points))
        Path(stim_path).parent.mkdir(parents=True, exist_ok=True)
        Path(stim_path).write_text("\n".join(lines) + "\n")

        lines = [f"records {len(self.records)}"]
        for port, lane, epoch, kind, exp, values in self.records:
            lines.append(f"rec {port} {lane} {epoch} {kind} {exp} {len(values)}")
            for index, value in enumerate(values):
                lines.append(f"{index} {value.real:.6f} {value.imag:.6f}")
        Path(expect_path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--expect", required=True)
    args = parser.parse_args()
    plan = Plan(args.seed)
    plan.build()
    plan.write(args.stim, args.expect)


if __name__ == "__main__":
    main()
