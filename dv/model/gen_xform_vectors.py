#!/usr/bin/env python3
"""Writes transform path jobs whose expected values come from the bit-true model.

The file has the format that the transform path bench reads with +VECTORS=, so
the bench can compare the RTL with the model at a tolerance of 0 LSB.

Run from anywhere: python3 dv/model/gen_xform_vectors.py [output file]. With --wide it
writes the jobs of an output path instead, whose inverse inputs reach the filter bank's
limit of +-(2^17 - 32), into bittrue_path_wide.txt.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import abt_xform as xf  # noqa: E402

OUT = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "xform" / "bittrue_path.txt"
OUT_WIDE = OUT.with_name("bittrue_path_wide.txt")
FULL = 32767
OUT_LIMIT = (1 << 17) - 32  # largest output spectrum component of the filter bank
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


def worst_patterns(count):
    """Sign patterns over the 128 input components that drive the largest merge word and the
    largest core words of an inverse job with (-1)^k, from each word's coefficients."""
    gain = xf.inverse_word_gains().astype(float)  # [input component, word]
    merge = int(np.argmax(np.abs(gain[:, : 2 * xf.SLOTS]).sum(axis=0)))
    core = 2 * xf.SLOTS + np.argsort(-np.abs(gain[:, 2 * xf.SLOTS :]).sum(axis=0))
    chosen, patterns = [merge], []
    for word in core:
        if len(chosen) > count:
            break
        signs = np.sign(gain[:, word])
        if not any(np.array_equal(signs, p) or np.array_equal(signs, -p) for p in patterns):
            chosen.append(int(word))
            patterns.append(signs)
    patterns.insert(0, np.sign(gain[:, merge]))
    return [np.where(p >= 0, 1, -1) for p in patterns]


def build_wide(seed=1):
    """Forward jobs of 16-bit streams (restore FFTs) and inverse jobs at the output word's limit."""
    rng = np.random.default_rng(seed)
    jobs = []
    for name, samples in forward_cases(rng)[:6]:
        exp_in = int(rng.integers(-16, 9))
        re, im, exp_out = xf.forward_int(samples[0::2], samples[1::2], exp_in)
        jobs.append((f"fwd_{name}", 0, 0, exp_in, int(exp_out), KIND_TX_FFT, samples[0::2], samples[1::2], re, im))
    cases = [(f"worst_{i}", signs[: xf.SLOTS] * OUT_LIMIT + 1j * signs[xf.SLOTS :] * OUT_LIMIT)
             for i, signs in enumerate(worst_patterns(4))]
    cases += [("all_max", np.full(xf.SLOTS, OUT_LIMIT * (1 + 1j))), ("all_min", np.full(xf.SLOTS, -OUT_LIMIT * (1 + 1j)))]
    cases.append(("extremes", rng.choice([OUT_LIMIT, -OUT_LIMIT], xf.SLOTS)
                  + 1j * rng.choice([OUT_LIMIT, -OUT_LIMIT], xf.SLOTS)))
    cases += [(f"random_{i}", rng.integers(-OUT_LIMIT, OUT_LIMIT + 1, xf.SLOTS)
               + 1j * rng.integers(-OUT_LIMIT, OUT_LIMIT + 1, xf.SLOTS)) for i in range(3)]
    cases.append(("small", rng.integers(-50, 51, xf.SLOTS) + 1j * rng.integers(-50, 51, xf.SLOTS)))
    for name, slots in cases:
        exp_in = int(rng.integers(-16, 15))
        in_re = slots.real.astype(np.int64)
        in_im = slots.imag.astype(np.int64)
        re, im, exp_out = xf.inverse_int(in_re, in_im, exp_in, flip=True)
        jobs.append((f"inv_{name}", 1, 1, exp_in, int(exp_out), KIND_OUT_IFFT, in_re, in_im, re, im))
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
    if "--wide" in argv:
        argv = [arg for arg in argv if arg != "--wide"]
        write(build_wide(), pathlib.Path(argv[1]) if len(argv) > 1 else OUT_WIDE)
        return
    write(build(), pathlib.Path(argv[1]) if len(argv) > 1 else OUT)


if __name__ == "__main__":
    main(sys.argv)
