#!/usr/bin/env python3
"""Check a trace of the FFE bench against the decimated LMS of the receive equalizer note.

In phase g of 8 the FFE updates taps 4g .. 4g+3 by c_k -= 2^-mu e x(n-k), with e clipped to
[-2, 2) in s1.10, x truncated to s5.7 and the step an arithmetic right shift, on a tap
accumulator of s1.26 that saturates, and a load clears the bits below s1.14. The note fixes
neither the phase of the counter nor the pipeline delays from the ports, so the script tries
every phase and every delay of the error and of the samples, and passes only if one of them
gives every tap after every advance, bit for bit, from the load on.
"""

import sys

ACC_FRAC = 26
TAP_FRAC = 14
ACC_MAX = 2 ** (ACC_FRAC + 1) - 1
ACC_MIN = -(2 ** (ACC_FRAC + 1))
MAX_ERR_DELAY = 4
MAX_SAMPLE_DELAY = 24
MAX_ADAPT_DELAY = 4


def read(path):
    mu = taps = None
    advances, observed, load = [], [], {}
    load_at = None
    for line in open(path):
        words = line.split()
        if not words:
            continue
        if words[0] == "mu":
            mu, taps = int(words[1]), int(words[3])
        elif words[0] == "adv":
            advances.append((int(words[1]), int(words[2]), int(words[3])))
        elif words[0] == "taps":
            observed.append([int(w) if w.lstrip("-").isdigit() else None for w in words[1:]])
        elif words[0] == "load":
            load[int(words[1])] = int(words[2])
            load_at = len(advances)
    return mu, taps, advances, observed, [load[k] for k in range(taps)], load_at


def delta(mu, error, sample):
    e = max(-4096, min(4095, error)) >> 1  # s4.11 clipped to [-2, 2), then s1.10
    x = sample >> 4  # s5.11 to s5.7
    shift = mu - (ACC_FRAC - 17)
    product = e * x
    return product >> shift if shift >= 0 else product << -shift


def matches(mu, taps, advances, observed, start, load_at, phase0, err_delay, sample_delay,
            adapt_delay):
    acc = [t << (ACC_FRAC - TAP_FRAC) for t in start]
    first_adapt = next(m for m in range(load_at, len(advances)) if advances[m][2])
    for m in range(load_at, len(advances)):
        if m >= first_adapt + adapt_delay:
            g = (m + phase0) % 8
            error = advances[m - err_delay][1]
            for k in range(4 * g, 4 * g + 4):
                i = m - sample_delay - k
                if i < 0:
                    return m
                acc[k] = max(ACC_MIN, min(ACC_MAX, acc[k] - delta(mu, error, advances[i][0])))
        if [a >> (ACC_FRAC - TAP_FRAC) for a in acc] != observed[m]:
            return m
    return None


def main():
    mu, taps, advances, observed, start, load_at = read(sys.argv[1])
    if load_at is None or len(observed) != len(advances) or taps != 32:
        print("check_ffe_lms: trace incomplete")
        return 1
    best = (0, None)
    found = []
    for err_delay in range(MAX_ERR_DELAY + 1):
        for sample_delay in range(MAX_SAMPLE_DELAY + 1):
            for adapt_delay in range(MAX_ADAPT_DELAY + 1):
                for phase0 in range(8):
                    bad = matches(mu, taps, advances, observed, start, load_at, phase0,
                                  err_delay, sample_delay, adapt_delay)
                    if bad is None:
                        found.append((phase0, err_delay, sample_delay, adapt_delay))
                    elif bad > best[0]:
                        best = (bad, (phase0, err_delay, sample_delay, adapt_delay))
    updates = len(advances) - load_at
    if not found:
        print(f"check_ffe_lms: no phase and delays give the taps; the best held up to advance "
              f"{best[0] - load_at} of {updates} with phase, error, sample and adapt delay {best[1]}")
        return 1
    print(f"check_ffe_lms: {updates} advances match with phase, error, sample and adapt delay "
          f"{', '.join(str(f) for f in found)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
