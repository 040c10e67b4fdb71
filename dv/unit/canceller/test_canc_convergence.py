"""Echo and NEXT training with the bit-true update formats on the 100 m reference channel.

The filter bank and update are the bit-true model of the RTL. The transforms are numpy.fft
rounded to 16 bits with a block exponent, standing in for the transform unit.
"""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import canc_model as cm  # noqa: E402
import gen_vectors as gv  # noqa: E402

CHANNELS = HERE.parents[1] / "tests" / "cases" / "channels"
TARGET_DB = 50.0
BLOCKS = 700
STEP_SHIFT = 2
TX_EXP = 1  # the transform unit's TX spectra are the DFT of the DAC codes with exponent 1


def to_slots(bins, exponent=None):
    """Bins 0..64 to 16-bit slots, with the given exponent or one from the peak."""
    slots = np.zeros((cm.SLOTS, 2))
    slots[0] = [bins[0].real, bins[64].real]
    slots[1:, 0] = bins[1:64].real
    slots[1:, 1] = bins[1:64].imag
    if exponent is None:
        peak = max(np.max(np.abs(slots)), 1e-9)
        exponent = int(np.ceil(np.log2(peak / 32000.0)))
    data = np.clip(np.round(slots / 2.0**exponent), -(1 << 15), (1 << 15) - 1)
    return data.astype(np.int64), exponent


def to_bins(slots, exponent):
    bins = np.zeros(cm.BINS, dtype=complex)
    bins[0] = slots[0][0]
    bins[64] = slots[0][1]
    bins[1:64] = slots[1:, 0] + 1j * slots[1:, 1]
    return bins * 2.0 ** exponent


def channel(rate, name="ref100m"):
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


def ffe_quadrants(taps, main):
    """Quadrant of the FFE phase about its main tap in each of the 65 bins, from numpy.fft."""
    shifted = np.zeros(128)
    for index, tap in enumerate(taps):
        shifted[(index - main) % 128] = tap
    phase = np.angle(np.fft.rfft(shifted))
    return np.mod(np.round(phase / (np.pi / 2)), 4).astype(int)


def ffe_error(left, taps, main, start, length):
    """Slicer error of samples start..start+length-1 with the partner silent: the FFE output
    about its main tap, sum_k c_k left[n + main - k], with no decision to subtract."""
    out = np.zeros(length)
    for index, tap in enumerate(taps):
        lo = start + main - index
        segment = np.zeros(length)
        first = max(lo, 0)
        last = min(lo + length, left.shape[0])
        if last > first:
            segment[first - lo:last - lo] = left[first:last]
        out += tap * segment
    return out


def train_on(tx, rx, blocks, step_shift, rate_2g5=False, tx_exp=None, con_delay=3,
             gears=(), xtalk=None, ffe=None, rotate=True, load=None, band=None):
    """Trains on DAC codes tx and ADC samples rx and returns the cancellation per block.

    tx_exp fixes the TX spectrum exponent as the transform unit does, and con_delay is the
    number of blocks from a constraint launch to the sweep that merges its result. gears
    lists (block, step shift) pairs that take effect from the sweep of that block. With the
    noiseless crosstalk xtalk, the cancellation against it is returned as well.

    ffe = (taps per pair, main tap) selects the data-mode error: the FFE output of the
    residual, rotated per bin by minus the FFE phase rounded to a quadrant unless rotate is
    False. The constraint slot of every sweep that refreshes the quadrants is left unused,
    as in the update. load = (sweep, coefficients in bin order) replaces the words written
    by that sweep, and adaptation starts with the sweep after it. band = (first, last) bins of
    the 64-point DFT of each block in which the residual and the crosstalk energy are also
    returned, per block.
    """
    model = cm.Canceller()
    delay = cm.update_delay(rate_2g5)
    ctl = {"echo_adapt": load is None, "next_adapt": load is None, "mu_echo": step_shift,
           "mu_next": step_shift, "freeze": [False] * cm.PAIRS, "echo_parts": 8,
           "rate_2g5": rate_2g5}
    errors, launches, history, history_xt = {}, {}, [], []
    band_left, band_xt = [], []
    left_all = np.zeros((cm.PAIRS, tx.shape[1]))
    quads = None
    if ffe is not None:
        quads = [ffe_quadrants(ffe[0][pair], ffe[1]) for pair in range(cm.PAIRS)]
    for block in range(1, blocks):
        for start, shift in gears:
            if block == start:
                ctl["mu_echo"] = ctl["mu_next"] = shift
        # The quadrant refresh borrows the first four sweeps and every sixteenth.
        ctl["capture"] = ffe is not None and (block <= cm.PAIRS or block % 16 == 0)
        write = None
        if load is not None and block == load[0]:
            write = load[1]
        spectra = [to_slots(np.fft.rfft(tx[pair, (block - 1) * 64:(block + 1) * 64]), tx_exp)
                   for pair in range(cm.PAIRS)]
        result = model.sweep(block % cm.EPOCH_MOD, np.array([s for s, _ in spectra]),
                             [e for _, e in spectra], ctl, write=write)
        if write is not None:
            ctl["echo_adapt"] = ctl["next_adapt"] = True
        if result.get("con") is not None:
            launches[block] = result["con"]

        residual = total = residual_xt = total_xt = 0.0
        band_sums = [0.0, 0.0]
        err = []
        for pair in range(cm.PAIRS):
            estimate = np.fft.irfft(to_bins(result["out"][pair], result["out_exp"][pair]), 128)
            wanted = rx[pair, block * 64:(block + 1) * 64]
            left = wanted - estimate[64:]
            left_all[pair, block * 64:(block + 1) * 64] = left
            residual += np.sum(left ** 2)
            total += np.sum(wanted ** 2)
            if xtalk is not None:
                clean = xtalk[pair, block * 64:(block + 1) * 64]
                residual_xt += np.sum((clean - estimate[64:]) ** 2)
                total_xt += np.sum(clean ** 2)
                if band is not None:
                    spectrum_left = np.fft.fft(clean - estimate[64:])[band[0]:band[1] + 1]
                    spectrum_xt = np.fft.fft(clean)[band[0]:band[1] + 1]
                    band_sums[0] += np.sum(np.abs(spectrum_left) ** 2)
                    band_sums[1] += np.sum(np.abs(spectrum_xt) ** 2)
            if ffe is None:
                err.append(to_slots(np.fft.rfft(np.concatenate([np.zeros(64), left]))))
        history.append(10 * np.log10(total / max(residual, 1e-30)))
        history_xt.append(10 * np.log10(max(total_xt, 1e-30) / max(residual_xt, 1e-30)))
        band_left.append(band_sums[0])
        band_xt.append(band_sums[1])

        if ffe is None:
            errors[block + delay - 1] = (block % cm.EPOCH_MOD, err)
        elif block >= 2:
            # The FFE looks main taps ahead, so block - 1 is complete once block is known.
            for pair in range(cm.PAIRS):
                e = ffe_error(left_all[pair], ffe[0][pair], ffe[1], (block - 1) * 64, 64)
                spectrum = np.fft.rfft(np.concatenate([np.zeros(64), e]))
                if rotate:
                    spectrum = spectrum * (-1j) ** quads[pair]
                err.append(to_slots(spectrum))
            errors[block + delay - 2] = ((block - 1) % cm.EPOCH_MOD, err)
        if block in errors:
            tag, data = errors.pop(block)
            model.error_block(tag, np.array([s for s, _ in data]), [e for _, e in data])
        if block - con_delay + 1 in launches:
            con = launches.pop(block - con_delay + 1)
            data, exponent = gv.constraint_result(con)
            model.con_result({"kind": "con_fft", "pair": con["pair"], "part": con["part"],
                              "epoch": con["epoch"]}, data, exponent)
    if band is not None:
        return np.array(history), np.array(history_xt), np.array(band_left), np.array(band_xt)
    if xtalk is not None:
        return np.array(history), np.array(history_xt)
    return np.array(history)


def train(blocks, step_shift, seed=5):
    rng = np.random.default_rng(seed)
    echo, cross = channel("5g")
    length = (blocks + 2) * cm.SLOTS
    tx = (rng.integers(0, 16, size=(cm.PAIRS, length)) * 2 - 15) * 32  # DAC LSBs
    return train_on(tx, crosstalk(tx, echo, cross), blocks, step_shift, tx_exp=TX_EXP)


def test_training_reaches_target():
    history = train(BLOCKS, STEP_SHIFT)
    final = np.mean(history[-16:])
    print(f"cancellation after {BLOCKS} blocks at step shift {STEP_SHIFT}: {final:.1f} dB")
    assert final >= TARGET_DB
