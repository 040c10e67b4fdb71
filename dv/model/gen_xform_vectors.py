#!/usr/bin/env python3
"""Writes transform path jobs whose expected values come from the bit-true model.

The file has the format that the transform path bench reads with +VECTORS=, so
the bench can compare the RTL with the model at a tolerance of 0 LSB.

Run from anywhere: python3 dv/model/gen_xform_vectors.py [output file]
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import abt_xform as xf  # noqa: E402

OUT = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "xform" / "bittrue_path.txt"
FULL = 32767
KIND_TX_FFT, KIND_OUT_IFFT, KIND_CON_IFFT = 1, 2, 4


def forward_cases(rng):
    n = np.arange(xf.POINTS)
    cases = [
        ("impulse_0", np.where(n == 0, FULL, 0)),
        ("impulse_77", np.where(n == 77, -FULL - 1, 0)),
        ("dc_max", np.full(xf.POINTS, FULL)),
        ("dc_min", np.full(xf.POINTS, -FULL - 1)),
        ("nyquist", FULL * (-1) ** n),
        ("tone_17", np.round(FULL * np.cos(2 * np.pi * 17 * n / xf.POINTS + 0.4)).astype(int)),
        ("extremes", rng.choice([FULL, -FULL - 1], xf.POINTS)),
        ("small", rng.integers(-100, 101, xf.POINTS)),
        ("dac_window", rng.integers(-512, 512, xf.POINTS) * 64),
    ]
    cases += [(f"random_{i}", rng.integers(-FULL - 1, FULL + 1, xf.POINTS)) for i in range(4)]
    return cases


def inverse_cases(rng):
    cases = []
    for name, slot, value in (("bin_0", 0, FULL), ("bin_64", 0, 1j * FULL), ("bin_32", 1, FULL - 1j * FULL),
                              ("bin_1", int(np.flatnonzero(xf.SLOT_BIN == 1)[0]), FULL + 1j * FULL)):
        slots = np.zeros(xf.SLOTS, dtype=complex)
        slots[slot] = value
        cases.append((name, slots))
    cases.append(("extremes", rng.choice([FULL, -FULL - 1], xf.SLOTS) + 1j * rng.choice([FULL, -FULL - 1], xf.SLOTS)))
    cases.append(("small", rng.integers(-50, 51, xf.SLOTS) + 1j * rng.integers(-50, 51, xf.SLOTS)))
    cases += [
        (f"random_{i}", rng.integers(-FULL - 1, FULL + 1, xf.SLOTS) + 1j * rng.integers(-FULL - 1, FULL + 1, xf.SLOTS))
        for i in range(4)
    ]
    return cases


def build(seed=1):
    rng = np.random.default_rng(seed)
    jobs = []
    for name, samples in forward_cases(rng):
        exp_in = int(rng.integers(-16, 9))
        re, im, exp_out = xf.forward_int(samples[0::2], samples[1::2], exp_in)
        jobs.append((f"fwd_{name}", 0, 0, exp_in, int(exp_out), KIND_TX_FFT, samples[0::2], samples[1::2], re, im))
    for index, (name, slots) in enumerate(inverse_cases(rng)):
        for flip in (0, 1):
            exp_in = int(rng.integers(-16, 15))
            in_re = slots.real.astype(np.int64)
            in_im = slots.imag.astype(np.int64)
            re, im, exp_out = xf.inverse_int(in_re, in_im, exp_in, flip=bool(flip))
            kind = KIND_OUT_IFFT if flip else KIND_CON_IFFT
            jobs.append((f"inv_{name}_{flip}", 1, flip, exp_in, int(exp_out), kind, in_re, in_im, re, im))
    return jobs


def write(jobs, path):
    lines = [f"jobs {len(jobs)}"]
    for number, (name, inverse, flip, exp_in, exp_out, kind, in_re, in_im, re, im) in enumerate(jobs):
        # the first inverse job follows three idle frames, as a path changes direction only when idle
        gap = 3 if inverse and not jobs[number - 1][1] else 0
        lines.append(f"job {gap} {inverse} {flip} {exp_in} {exp_out} {kind} {number % 4} {number % 14} {number % 16} {name}")
        lines += [f"{int(a)} {int(b)}" for a, b in zip(in_re, in_im)]
        lines += [f"{i} {int(a)} {int(b)}" for i, (a, b) in enumerate(zip(re, im))]
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


def main(argv):
    write(build(), pathlib.Path(argv[1]) if len(argv) > 1 else OUT)


if __name__ == "__main__":
    main(sys.argv)
