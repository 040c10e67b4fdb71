#!/usr/bin/env python3
"""Stimulus and numpy.fft expectations for the transform path bench.

The expected values are floating point and come from numpy.fft alone. The slot
order and the exponent rule are taken from the unit's documentation.
"""

import argparse
from pathlib import Path

import numpy as np

POINTS = 128
SLOTS = 64
FULL = 32767
FWD_EXP_STEP = 7
INV_EXP_STEP = 1
EXP_MIN, EXP_MAX = -16, 15
KIND_TX_FFT, KIND_OUT_IFFT, KIND_CON_IFFT, KIND_RES_FFT = 1, 2, 4, 7


def slot_bins():
    """Bin of every slot except slot 0, which carries bins 0 and 64."""
    bins = [0, 32]
    for period in range(1, 16):
        bins += [32 - 2 * period, 32 + 2 * period]
    for period in range(16, 32):
        bins += [2 * (period - 16) + 1, 63 - 2 * (period - 16)]
    assert sorted(bins[1:]) == list(range(1, 64))
    return bins


SLOT_BIN = slot_bins()


def forward_expect(samples, exp_in):
    """Slot-ordered spectrum of 128 real samples, in output mantissa units."""
    exp_out = exp_in + FWD_EXP_STEP
    spectrum = np.fft.fft(samples.astype(float)) * 2.0 ** (exp_in - exp_out)
    out = np.empty(SLOTS, dtype=complex)
    out[0] = spectrum[0].real + 1j * spectrum[64].real
    for slot in range(1, SLOTS):
        out[slot] = spectrum[SLOT_BIN[slot]]
    return out, exp_out


def inverse_expect(slots, exp_in, flip):
    """Time points m (re = sample 2m, im = sample 2m+1) of the 128-point inverse."""
    exp_out = exp_in + INV_EXP_STEP
    half = np.zeros(65, dtype=complex)
    half[0] = slots[0].real
    half[64] = slots[0].imag
    for slot in range(1, SLOTS):
        half[SLOT_BIN[slot]] = slots[slot]
    if flip:
        half *= (-1.0) ** np.arange(65)
    samples = np.fft.irfft(half, POINTS) * 2.0 ** (exp_in - exp_out)
    return samples[0::2] + 1j * samples[1::2], exp_out


def clip16(values):
    return np.clip(np.round(values), -FULL - 1, FULL).astype(int)


def forward_inputs(rng):
    n = np.arange(POINTS)
    cases = [
        ("impulse_0", np.where(n == 0, FULL, 0)),
        ("impulse_1", np.where(n == 1, FULL, 0)),
        ("impulse_77", np.where(n == 77, -FULL - 1, 0)),
        ("dc_max", np.full(POINTS, FULL)),
        ("dc_min", np.full(POINTS, -FULL - 1)),
        ("nyquist", FULL * (-1) ** n),
        ("tone_5", clip16(FULL * np.cos(2 * np.pi * 5 * n / POINTS))),
        ("tone_32", clip16(FULL * np.sin(2 * np.pi * 32 * n / POINTS + 0.3))),
        ("tone_63", clip16(FULL * np.cos(2 * np.pi * 63 * n / POINTS))),
        ("extremes", rng.choice([FULL, -FULL - 1], POINTS)),
        ("zero", np.zeros(POINTS, dtype=int)),
        ("small", rng.integers(-100, 101, POINTS)),
        ("half_zero", np.concatenate([np.zeros(64, dtype=int), rng.integers(-FULL, FULL, 64)])),
    ]
    for index in range(12):
        cases.append((f"random_{index}", rng.integers(-FULL - 1, FULL + 1, POINTS)))
    return cases


def inverse_inputs(rng):
    cases = []

    def single(name, slot, value):
        slots = np.zeros(SLOTS, dtype=complex)
        slots[slot] = value
        cases.append((name, slots))

    single("bin_0", 0, FULL)
    single("bin_64", 0, 1j * FULL)
    single("bin_32", 1, FULL - 1j * FULL)
    single("bin_1", SLOT_BIN.index(1), FULL + 1j * FULL)
    single("bin_63", SLOT_BIN.index(63), -FULL - 1 + 1j * FULL)
    flat = np.full(SLOTS, FULL + 0j)
    flat[0] = FULL + 1j * FULL
    cases.append(("flat", flat))
    cases.append(("extremes", rng.choice([FULL, -FULL - 1], SLOTS)
                  + 1j * rng.choice([FULL, -FULL - 1], SLOTS)))
    cases.append(("small", rng.integers(-50, 51, SLOTS) + 1j * rng.integers(-50, 51, SLOTS)))
    for index in range(12):
        cases.append((f"random_{index}", rng.integers(-FULL - 1, FULL + 1, SLOTS)
                      + 1j * rng.integers(-FULL - 1, FULL + 1, SLOTS)))
    return cases


def build_jobs(seed):
    rng = np.random.default_rng(seed)
    jobs = []
    for name, samples in forward_inputs(rng):
        exp_in = int(rng.integers(EXP_MIN, EXP_MAX - FWD_EXP_STEP + 1))
        expect, exp_out = forward_expect(samples, exp_in)
        words = samples[0::2] + 1j * samples[1::2]
        gap = int(rng.integers(1, 3)) if rng.random() < 0.2 else 0
        jobs.append(dict(name="fwd_" + name, inverse=0, flip=0, exp_in=exp_in, exp_out=exp_out,
                         kind=KIND_TX_FFT, gap=gap, words=words, expect=expect))
    first_inverse = True
    for name, slots in inverse_inputs(rng):
        for flip in (0, 1):
            exp_in = int(rng.integers(EXP_MIN, EXP_MAX - INV_EXP_STEP + 1))
            expect, exp_out = inverse_expect(slots, exp_in, flip)
            # a path changes direction only when it is idle
            gap = 3 if first_inverse else (int(rng.integers(1, 3)) if rng.random() < 0.2 else 0)
            first_inverse = False
            jobs.append(dict(name=f"inv_{name}_{flip}", inverse=1, flip=flip, exp_in=exp_in,
                             exp_out=exp_out, kind=KIND_OUT_IFFT if flip else KIND_CON_IFFT,
                             gap=gap, words=slots, expect=expect))
    return jobs


def write_jobs(jobs, path, rng):
    lines = [f"jobs {len(jobs)}"]
    for job in jobs:
        pair = int(rng.integers(0, 4))
        part = int(rng.integers(0, 14))
        epoch = int(rng.integers(0, 16))
        lines.append(f"job {job['gap']} {job['inverse']} {job['flip']} {job['exp_in']} "
                     f"{job['exp_out']} {job['kind']} {pair} {part} {epoch} {job['name']}")
        for word in job["words"]:
            lines.append(f"{int(word.real)} {int(word.imag)}")
        for index, value in enumerate(job["expect"]):
            lines.append(f"{index} {value.real:.6f} {value.imag:.6f}")
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    jobs = build_jobs(args.seed)
    write_jobs(jobs, args.out, np.random.default_rng(args.seed + 1000))


if __name__ == "__main__":
    main()
