#!/usr/bin/env python3
"""Peak and saturation rate of the equalizer input in DATA, per channel, rate and pair.

The held gain is the one at which the mean magnitude of the partner's PAM2
training signal meets the AGC target, raised by a margin for the spread of the
held mean. The peak bound is 16 levels times the sum of the magnitudes of the
through response, plus the echo and NEXT left at the cancellation target
(sum of magnitudes at most the square root of taps times energy), the DC band
and the noise at 10^-12. The rate comes from the exact distribution of the
through term for independent precoded symbols uniform over the DAC codes,
with the noise added. With --dump the measured tail of a link test's input is
printed beside it.

python3 dv/model/eq_range_study.py [--margin 0.11] [--dump DIR --gains G0,G1,G2,G3]
"""

import argparse
import math
import pathlib
import sys

import numpy as np

import abt_model
import abt_plant
import abt_rxeq

CHANNELS = [("ref100m", "5g"), ("ref100m", "2g5"), ("short10m", "5g"), ("short10m", "2g5")]
DAC_PEAK = 512  # DAC LSB of the largest precoded value, 16 levels
TRAIN_DAC = 288  # DAC LSB of the PAM2 training levels, 9 levels
CANCEL_DB = 50.0  # cancellation target of the requirements
DC_BAND = 1.0  # ADC LSB of offset that the fine offset can leave
ROUNDING = 0.5  # ADC LSB
NOISE_SIGMAS = 7.13  # two-sided Gaussian tail of 10^-12
RATE_TARGET = 1e-12
HELD_MARGIN = 0.11  # held mean against the long-average gain, worst seen (converter note, Held gain)
GRID = 1 << 18
AGC_TARGET = 0x340  # AGC.TARGET after reset, u4.8


def training_gain(channel, pair, target, symbols=1 << 17, seed=1):
    """Gain (1.0 = code 512) at which the mean magnitude of the training signal meets the target."""
    rng = np.random.default_rng(seed)
    h = channel.il[pair]
    sent = rng.choice([-TRAIN_DAC, TRAIN_DAC], symbols).astype(float)
    r = np.convolve(sent, h)[len(h) : symbols]
    r += rng.normal(0.0, channel.noise_rms, len(r))
    return target * abt_model.AGC_UNIT / np.mean(np.abs(r))


def residual_sum(channel, pair):
    """Largest sum of magnitudes of the echo and NEXT left at the cancellation target, ADC LSB per DAC LSB."""
    scale = 10 ** (-CANCEL_DB / 10)
    echo = math.sqrt(channel.echo.shape[1] * np.sum(channel.echo[pair] ** 2) * scale)
    nxt = math.sqrt(channel.next[pair].size * np.sum(channel.next[pair] ** 2) * scale)
    return echo + nxt


def through_distribution(taps, noise_rms, limit):
    """Grid, density and the probability of |x| >= limit for sum taps_k u_k + noise, u_k uniform on [-1, 1]."""
    span = np.sum(np.abs(taps)) + 12 * noise_rms + limit
    step = 2 * span / GRID
    omega = 2 * np.pi * np.fft.fftfreq(GRID, step)
    phi = np.exp(-0.5 * (noise_rms * omega) ** 2)
    for a in taps:
        phi = phi * np.sinc(omega * a / np.pi)
    x = (np.arange(GRID) - GRID // 2) * step
    density = np.fft.fftshift(np.fft.ifft(phi).real) / step
    return x, density, step


def tail_level(x, density, step, rate):
    """Smallest level whose two-sided tail is below the rate."""
    order = np.argsort(-np.abs(x))
    cumulative = np.cumsum(density[order]) * step
    return float(np.abs(x[order][np.searchsorted(cumulative, rate)]))


def study(name, rate, margin=HELD_MARGIN, target=AGC_TARGET, limit=abt_rxeq.EQ_LIMIT):
    """One row per pair: gains, peak bound, level of 10^-12 and the saturation rate."""
    channel = abt_plant.Channel(name, rate)
    rows = []
    for pair in range(abt_plant.NUM_PAIRS):
        nominal = training_gain(channel, pair, target / abt_model.AGC_TARGET_ONE)
        gain = nominal * (1 + margin)
        unit = gain / abt_model.AGC_UNIT  # equalizer input per ADC LSB
        through = unit * DAC_PEAK * np.sum(np.abs(channel.il[pair]))
        fixed = unit * (DAC_PEAK * residual_sum(channel, pair) + DC_BAND + ROUNDING)
        noise = unit * channel.noise_rms
        x, density, step = through_distribution(unit * DAC_PEAK * channel.il[pair], noise, limit)
        level = tail_level(x, density, step, RATE_TARGET) + fixed
        # the fixed part is taken at its worst, moving the whole distribution towards the limit
        beyond = np.abs(x) >= limit - fixed
        saturation = max(float(np.sum(density[beyond]) * step), 0.0)
        rows.append(
            {
                "pair": pair,
                "gain_code": round(nominal * abt_model.AGC_CODE_ONE),
                "held_code": round(gain * abt_model.AGC_CODE_ONE),
                "rms": float(np.sqrt(np.sum(density * x * x) * step)),
                "bound": through + fixed + NOISE_SIGMAS * noise,
                "level": level,
                "saturation": saturation,
            }
        )
    return rows


def measured_tail(directory, name, rate, gains, limit=abt_rxeq.EQ_LIMIT):
    """Equalizer input in DATA rebuilt from a link dump: ADC less the plant's echo and NEXT, times the gain."""
    dump = abt_model.load_dump(pathlib.Path(directory) / "link_dump.txt")
    channel = abt_plant.Channel(name, rate)
    rest = dump["adc"] - channel.crosstalk(dump["dac"].astype(float))
    lines = np.nonzero(dump["states"] == abt_model.ST_DATA)[0]
    out = []
    for pair, code in enumerate(gains):
        r = rest[pair, lines] - np.mean(rest[pair, lines])
        eq = np.abs(r * code / abt_model.AGC_CODE_ONE / abt_model.AGC_UNIT)
        out.append(
            {
                "pair": pair,
                "samples": len(eq),
                "largest": float(eq.max()),
                "beyond_14": float(np.mean(eq >= 14.0)),
                "at_limit": int(np.sum(eq >= limit)),
            }
        )
    return out


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--margin", type=float, default=HELD_MARGIN, help="held gain over the long average")
    parser.add_argument("--limit", type=float, default=abt_rxeq.EQ_LIMIT, help="equalizer input limit")
    parser.add_argument("--dump", help="link test output folder with link_dump.txt")
    parser.add_argument("--channel", default="ref100m")
    parser.add_argument("--rate", default="5g")
    parser.add_argument("--gains", help="held gain codes of the dump's run, four values")
    args = parser.parse_args(argv)

    if args.dump:
        gains = [int(v) for v in args.gains.split(",")]
        for row in measured_tail(args.dump, args.channel, args.rate, gains, args.limit):
            print(
                f"pair {row['pair']}: {row['samples']} DATA samples, largest {row['largest']:.2f}, "
                f"share at 14 or more {row['beyond_14']:.1e}, at the limit {row['at_limit']}"
            )
        return 0
    print(f"limit {args.limit}, held gain {args.margin:+.0%} over the long average")
    print("channel  rate pair gain held  rms   bound  level(1e-12)  P(saturation)")
    for name, rate in CHANNELS:
        for row in study(name, rate, args.margin, limit=args.limit):
            print(
                f"{name:8} {rate:4} {row['pair']:4} {row['gain_code']:4} {row['held_code']:4} "
                f"{row['rms']:5.2f} {row['bound']:6.2f} {row['level']:8.2f}      {row['saturation']:.1e}"
            )
    return 0


if __name__ == "__main__":
    sys.exit(main())
