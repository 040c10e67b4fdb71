#!/usr/bin/env python3
"""Cancellation floor of the spectral canceller with each fixed-point stage made ideal.

The algorithm is that of canc_model (lane pairing, delayed gradient, round-robin constraint
with its turnaround), vectorized over bins and partitions. Every rounding point of the
hardware is a quantizer that can be switched off, so a run with one stage ideal shows what
that stage costs.
"""

import argparse
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import canc_model as cm  # noqa: E402

CHANNELS = HERE.parents[1] / "tests" / "cases" / "channels"
STAGES = ["tx", "spec", "out", "est", "err", "norm", "serr", "coef", "con"]
ADC_MAX = (1 << 11) - 1
SETTLE = 32  # blocks averaged for a figure


def load_channel(name, rate):
    span, next_span = (512, 128) if rate == "5g" else (256, 64)
    echo = np.loadtxt(CHANNELS / f"{name}_{rate}_echo.txt", comments="#").reshape(cm.PAIRS, span)
    cross = np.loadtxt(CHANNELS / f"{name}_{rate}_next.txt", comments="#").reshape(
        cm.PAIRS, 3, next_span)
    return echo, cross


def crosstalk(tx, echo, cross):
    length = tx.shape[1]
    rx = np.zeros((cm.PAIRS, length))
    for pair in range(cm.PAIRS):
        rx[pair] += np.convolve(tx[pair], echo[pair])[:length]
        others = [source for source in range(cm.PAIRS) if source != pair]
        for rank, source in enumerate(others):
            rx[pair] += np.convolve(tx[source], cross[pair, rank])[:length]
    return rx


def round_half_up(value, lsb):
    return np.floor(value / lsb + 0.5) * lsb


def quant(value, lsb, width, on):
    """Half-up rounding of both components to lsb and saturation to width bits."""
    if not on:
        return value
    top = ((1 << (width - 1)) - 1) * lsb
    low = -(1 << (width - 1)) * lsb
    re = np.clip(round_half_up(value.real, lsb), low, top)
    im = np.clip(round_half_up(value.imag, lsb), low, top)
    return re + 1j * im


def block_float(value, width, headroom, on):
    """Block-floating word of width bits whose exponent puts the peak below 2^headroom."""
    if not on:
        return value
    peak = max(np.max(np.abs(value.real)), np.max(np.abs(value.imag)), 1e-30)
    exponent = int(np.ceil(np.log2(peak / headroom)))
    return quant(value, 2.0**exponent, width, True)


def lane_parts(epoch):
    """Partition served by each of the seven gradient lanes when every partition adapts."""
    odd = epoch & 1
    return [cm.grad_lane_part(lane, bool(odd)) for lane in range(cm.GRAD_PER_PAIR)]


def train(tx, rx, xtalk, schedule, quantized, rate="5g", con_delay=5, coef_frac=17,
          coef_w=20, dither=False, seed=0, spec_lsb=4.0, fixed_launch=False):
    """Trains from zero and returns the cancellation per block against rx and xtalk."""
    q = {stage: stage in quantized for stage in STAGES}
    rng = np.random.default_rng(seed)
    rate_2g5 = rate == "2g5"
    delay = cm.update_delay(rate_2g5)
    active = np.array(cm.active_lanes(rate_2g5, 8)).reshape(cm.PAIRS, cm.PARTS)
    source = np.array([[cm.part_source(p, j) for j in range(cm.PARTS)] for p in range(cm.PAIRS)])
    part_delay = np.array([cm.part_delay(j) for j in range(cm.PARTS)])
    depth = cm.ECHO_PARTS + delay
    coef_lsb = 2.0**-coef_frac
    coef = np.zeros((cm.PAIRS, cm.PARTS, cm.BINS), dtype=complex)
    history = np.zeros((cm.PAIRS, depth, cm.BINS), dtype=complex)
    power = np.zeros((cm.PAIRS, cm.BINS))
    power_init = np.zeros(cm.PAIRS, dtype=bool)
    errors = {}
    flight = {}  # lane -> (launch block, correction)
    rr_next = 0
    out_rx, out_xt = [], []
    blocks = tx.shape[1] // 64 - 1
    mu_of = np.concatenate([[mu] * n for n, mu in schedule])

    for block in range(1, blocks):
        mu = mu_of[min(block, len(mu_of) - 1)]
        spectrum = np.fft.rfft(tx[:, (block - 1) * 64:(block + 1) * 64], axis=1)
        spectrum = quant(spectrum, 2.0, 16, q["tx"])
        spectrum = quant(spectrum, spec_lsb, cm.SPEC_W, q["spec"])
        history = np.concatenate([spectrum[:, None, :], history[:, :-1, :]], axis=1)
        valid = np.arange(depth) <= block - 1
        fdl = history * valid[None, :, None]

        # filter output
        words = fdl[source, part_delay[None, :]]  # pair, partition, bin
        y = np.sum(coef * words * active[:, :, None], axis=1)
        left_rx = np.zeros((cm.PAIRS, 64))
        left_xt = np.zeros((cm.PAIRS, 64))
        err_spec = np.zeros((cm.PAIRS, cm.BINS), dtype=complex)
        err_exp_lsb = np.zeros(cm.PAIRS)
        for pair in range(cm.PAIRS):
            out = block_float(y[pair], 16, 2.0**14, q["out"])
            est = np.fft.irfft(out, 128)[64:]
            if q["est"]:
                est = np.floor(est * 16 + 0.5) / 16
            wanted = rx[pair, block * 64:(block + 1) * 64]
            left = wanted - est
            left_rx[pair] = left
            left_xt[pair] = xtalk[pair, block * 64:(block + 1) * 64] - est
            e = np.fft.rfft(np.concatenate([np.zeros(64), left]))
            peak = max(np.max(np.abs(e.real)), np.max(np.abs(e.imag)), 1e-30)
            err_exp_lsb[pair] = 2.0 ** int(np.ceil(np.log2(peak / 32000.0)))
            err_spec[pair] = quant(e, err_exp_lsb[pair], 16, q["err"])
        rx_block = rx[:, block * 64:(block + 1) * 64]
        xt_block = xtalk[:, block * 64:(block + 1) * 64]
        out_rx.append(10 * np.log10(np.sum(rx_block**2) / max(np.sum(left_rx**2), 1e-30)))
        out_xt.append(10 * np.log10(np.sum(xt_block**2) / max(np.sum(left_xt**2), 1e-30)))

        # normalizer and scaled error, read in the sweep that takes the block
        total = 4096.0 + np.sum(power * power_init[:, None], axis=0)
        if q["norm"]:
            total = np.floor(total)
            lead = np.floor(np.log2(total))
            recip = np.floor(2.0 ** (16 + lead) / total) * 2.0 ** -(16 + lead + 10)
        else:
            recip = 1.0 / (total * 1024.0)
        scaled = err_spec * recip[None, :]
        if q["serr"]:
            scaled = np.stack([quant(scaled[p], err_exp_lsb[p] * 2.0**-23, cm.SERR_W, True)
                               for p in range(cm.PAIRS)])
        errors[block + delay] = scaled

        # power refresh of one TX pair
        refresh = block % cm.PAIRS
        inst = np.abs(spectrum[refresh]) ** 2 / 1024.0
        inst[0] = spectrum[refresh, 0].real ** 2 / 1024.0
        inst[64] = spectrum[refresh, 64].real ** 2 / 1024.0
        if q["norm"]:
            inst = np.minimum(np.floor(inst), (1 << cm.POW_W) - 1)
        if power_init[refresh]:
            step = (inst - power[refresh]) / 8.0
            power[refresh] += np.floor(step) if q["norm"] else step
        else:
            power[refresh] = inst
            power_init[refresh] = True

        # constraint launch, merge and the gradient
        lanes = [(p, j) for p in range(cm.PAIRS) for j in range(cm.PARTS) if active[p, j]]
        merge = [lane for lane, (start, _) in flight.items() if start + con_delay == block]
        launch = lanes[rr_next % len(lanes)]
        rr_next += 1
        if launch in flight:
            launch = None
        scaled_now = errors.pop(block, None)
        new = coef.copy()
        for pair in range(cm.PAIRS):
            for part in lane_parts(block):
                if not active[pair, part]:
                    part = cm.grad_lane_part(cm.part_grad_lane(part), part < cm.NEXT_BASE)
                served = (pair, part)
                merged = [lane for lane in merge if lane[0] == pair
                          and cm.part_grad_lane(lane[1]) == cm.part_grad_lane(part)]
                if merged:
                    lane = merged[0]
                    new[lane] = coef[lane] - flight.pop(lane)[1]
                    if q["coef"]:
                        new[lane] = quant(new[lane], coef_lsb, coef_w, True)
                    continue
                if (scaled_now is None or served in flight or served == launch
                        or not active[pair, part]):
                    continue
                x = fdl[source[pair, part], part_delay[part] + delay]
                grad = np.conj(x) * scaled_now[pair]
                grad[0] = x[0].real * scaled_now[pair, 0].real
                grad[64] = x[64].real * scaled_now[pair, 64].real
                delta = grad * 2.0**-mu
                if q["coef"]:
                    if dither:
                        noise = rng.random((2, cm.BINS)) - 0.5
                        delta = (np.floor(delta.real / coef_lsb + 0.5 + noise[0])
                                 + 1j * np.floor(delta.imag / coef_lsb + 0.5 + noise[1]))
                        delta *= coef_lsb
                    else:
                        delta = quant(delta, coef_lsb, coef_w + 1, True)
                    new[served] = quant(coef[served] + delta, coef_lsb, coef_w, True)
                else:
                    new[served] = coef[served] + delta
        if launch is not None:
            # The launch is scaled by its peak, and the IFFT rounds at twice the launch LSB.
            peak = max(np.max(np.abs(coef[launch].real)), np.max(np.abs(coef[launch].imag)))
            shift = 0
            for k in range(1, 5):
                if not fixed_launch and peak < 2.0 ** (1 - k):
                    shift = k
            lsb = 2.0 ** (-13 - shift)
            data = quant(coef[launch], lsb, 16, q["con"])
            taps = np.fft.irfft(data, 128)
            if q["con"]:
                taps = round_half_up(taps, 2 * lsb)
            taps[:64] = 0.0
            correction = np.fft.rfft(taps)
            correction = block_float(correction, 16, 32000.0, q["con"])
            if q["con"]:
                correction = round_half_up(correction.real, coef_lsb) + 1j * round_half_up(
                    correction.imag, coef_lsb)
            flight[launch] = (block, correction)
        coef = new
    return np.array(out_rx), np.array(out_xt)


def vectors(channel, rate, blocks, seed, noise_rms=0.0):
    rng = np.random.default_rng(seed)
    tx = ((rng.integers(0, 16, size=(cm.PAIRS, (blocks + 1) * 64)) * 2 - 15) * 32).astype(float)
    echo, cross = load_channel(channel, rate)
    xtalk = crosstalk(tx, echo, cross)
    rx = np.clip(np.round(xtalk + noise_rms * rng.standard_normal(xtalk.shape)),
                 -ADC_MAX - 1, ADC_MAX)
    return tx, rx, xtalk


def parse_schedule(text):
    """Gear schedule as 'blocks:mu,blocks:mu,...'."""
    return [tuple(int(v) for v in gear.split(":")) for gear in text.split(",")]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--channel", default="ref100m")
    parser.add_argument("--rate", default="5g", choices=["5g", "2g5"])
    parser.add_argument("--schedule", default="600:2")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--noise", type=float, default=0.0, help="ADC noise, LSB rms")
    parser.add_argument("--coef-frac", type=int, default=17)
    parser.add_argument("--dither", action="store_true")
    parser.add_argument("--spec-lsb", type=float, default=4.0, help="stored spectrum LSB, DAC")
    parser.add_argument("--fixed-launch", action="store_true",
                        help="constraint launch at a fixed scale, without its own peak")
    parser.add_argument("--runs", default="all,none," + ",".join("-" + s for s in STAGES),
                        help="all, none, -STAGE (all but STAGE), +STAGE (STAGE alone)")
    args = parser.parse_args()

    schedule = parse_schedule(args.schedule)
    blocks = sum(n for n, _ in schedule)
    tx, rx, xtalk = vectors(args.channel, args.rate, blocks, args.seed, args.noise)
    con_delay = 5 if args.rate == "5g" else 3
    print(f"{args.channel} {args.rate} schedule {args.schedule} noise {args.noise}")
    print(f"{'run':>8} {'vs rx dB':>9} {'vs echo dB':>11}")
    for run in args.runs.split(","):
        if run == "all":
            stages = set(STAGES)
        elif run == "none":
            stages = set()
        elif run.startswith("-"):
            stages = set(STAGES) - {run[1:]}
        else:
            stages = {run[1:]}
        db_rx, db_xt = train(tx, rx, xtalk, schedule, stages, args.rate, con_delay,
                             args.coef_frac, dither=args.dither, seed=args.seed,
                             spec_lsb=args.spec_lsb, fixed_launch=args.fixed_launch)
        print(f"{run:>8} {np.mean(db_rx[-SETTLE:]):9.1f} {np.mean(db_xt[-SETTLE:]):11.1f}",
              flush=True)


if __name__ == "__main__":
    main()
