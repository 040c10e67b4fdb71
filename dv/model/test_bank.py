"""Bit-true filter bank sweep against exact arithmetic and time-domain taps."""

import pathlib

import numpy as np
import pytest

import abt_bank as bank
import abt_canceller as canc
import abt_xform as xf


def exact_output(model, active):
    """Exact sum of W * X of the held spectra, as complex values."""
    out = np.zeros((bank.NUM_PAIRS, bank.SLOTS), dtype=complex)
    for pair in range(bank.NUM_PAIRS):
        for j in range(bank.PARTS):
            src, d = bank.part_source(pair, j), bank.part_delay(j)
            if not active[j] or not model.held[src, d]:
                continue
            x = (model.fdl_re[src, d] + 1j * model.fdl_im[src, d]) * 2.0 ** model.fdl_exp[src, d]
            w = (model.coef_re[pair, j] + 1j * model.coef_im[pair, j]) / 2.0**bank.COEF_FRAC
            term = w * x
            term[0] = w[0].real * x[0].real + 1j * w[0].imag * x[0].imag
            out[pair] += term
    return out


@pytest.mark.parametrize("rate,echo_parts", [("5g", 8), ("5g", 5), ("2g5", 8), ("2g5", 5)])
def test_sweep_matches_exact_sum_within_rounding(rate, echo_parts):
    rng = np.random.default_rng(41)
    model = bank.Bank()
    model.coef_re[:] = rng.integers(-(1 << 14), 1 << 14, model.coef_re.shape)
    model.coef_im[:] = rng.integers(-(1 << 14), 1 << 14, model.coef_im.shape)
    active = bank.active_set(rate, echo_parts)
    worst = 0.0
    tx_exp = np.array([-3, 0, 2, 4])  # steady, so the predicted shift holds
    for block in range(14):
        tx_re = rng.integers(-(1 << 13), 1 << 13, (4, 64))
        tx_im = rng.integers(-(1 << 13), 1 << 13, (4, 64))
        if block == 10:
            model.restart()
        out_re, out_im, out_exp = model.sweep(tx_re, tx_im, tx_exp, active)
        exact = exact_output(model, active) / 2.0 ** out_exp[:, None]
        assert np.all(np.abs(out_re) < bank.OUT_LIMIT) and np.all(np.abs(out_im) < bank.OUT_LIMIT)
        diff = np.maximum(np.abs(out_re - exact.real), np.abs(out_im - exact.imag))
        shift = out_exp - (held_max(model, active) - bank.SUM_LSB)
        assert np.all(diff <= 0.5 + 14 * 2 / 2.0 ** shift[:, None])
        worst = max(worst, diff.max())

        # one spare bit of the 18-bit word above the peak, and the level's 3.25 bits below it
        if block > 1:
            peak = np.maximum(np.abs(out_re), np.abs(out_im)).max(axis=1)
            assert np.all((peak >= 1 << 12) & (peak < 1 << 16))
    print(f"{rate} echo {echo_parts}: largest error {worst:.3f} output LSB")


def held_max(model, active):
    """Largest held exponent among the active partitions of each pair."""
    out = np.zeros(4, dtype=int)
    for p in range(4):
        exps = [
            model.fdl_exp[bank.part_source(p, j), bank.part_delay(j)]
            for j in range(bank.PARTS)
            if active[j] and model.held[bank.part_source(p, j), bank.part_delay(j)]
        ]
        out[p] = max(exps) if exps else 0
    return out


def test_stored_spectrum_rounding_and_saturation():
    # half up by one bit, then 14-bit saturation at both ends
    model = bank.Bank()
    values = [-(1 << 15), -16386, -16385, -6, -5, -2, -1, 0, 1, 2, 5, 6, 16381, 16382, 16383, (1 << 15) - 1]
    expected = [-8192, -8192, -8192, -3, -2, -1, 0, 0, 1, 1, 3, 3, 8191, 8191, 8191, 8191]
    tx_re = np.zeros((4, 64), dtype=np.int64)
    tx_re[:, : len(values)] = values
    model.store(tx_re, -tx_re, np.array([0, 1, 2, 3]))
    assert list(model.fdl_re[0, 0, : len(values)]) == expected
    negated = [8191, 8191, 8191, 3, 3, 1, 1, 0, 0, -1, -2, -3, -8190, -8191, -8191, -8192]
    assert list(model.fdl_im[0, 0, : len(values)]) == negated
    assert list(model.fdl_exp[:, 0]) == [1, 2, 3, 4]


def test_active_partitions():
    # 2.5G keeps ceil(echo_parts / 2) echo partitions and the NEXT partitions at delay 0
    for echo_parts in range(1, 9):
        full = bank.active_set("5g", echo_parts)
        half = bank.active_set("2g5", echo_parts)
        assert list(np.flatnonzero(full)) == list(range(echo_parts)) + list(range(8, 14))
        assert list(np.flatnonzero(half)) == list(range(-(-echo_parts // 2))) + [8, 10, 12]
    assert [int(bank.active_set("2g5", n)[:8].sum()) for n in range(1, 9)] == [1, 1, 2, 2, 3, 3, 4, 4]


def test_bank_output_is_linear_convolution():
    # coefficients from 64-tap responses, TX spectra from DAC codes, float IFFT
    rng = np.random.default_rng(42)
    model = bank.Bank()
    active = bank.active_set("5g", 8)
    taps = rng.normal(0, 0.02, (4, bank.PARTS, 64))
    spec = np.fft.rfft(np.concatenate([taps, np.zeros_like(taps)], axis=-1), axis=-1)
    slots = xf.bins_to_slots(spec)
    model.coef_re[:] = np.round(slots.real * 2**bank.COEF_FRAC).astype(np.int64)
    model.coef_im[:] = np.round(slots.imag * 2**bank.COEF_FRAC).astype(np.int64)
    quantized = np.fft.irfft(xf.slots_to_bins(model.coef_re + 1j * model.coef_im) / 2**bank.COEF_FRAC, 128, axis=-1)

    dac = rng.integers(-512, 512, (4, 20 * 64))
    previous = np.zeros((4, 64), dtype=np.int64)
    outputs = []
    for m in range(20):
        block = dac[:, m * 64 : (m + 1) * 64]
        x = xf.bins_to_slots(np.fft.rfft(np.concatenate([previous, block], axis=1), axis=1))
        previous = block
        out_re, out_im, out_exp = model.sweep(np.round(x.real), np.round(x.imag), np.zeros(4, dtype=int), active)
        y = xf.slots_to_bins(bank.value(out_re, out_im, out_exp))
        outputs.append(np.fft.irfft(y, 128, axis=1)[:, 64:])
    est = np.concatenate(outputs, axis=1)

    # direct convolution with the taps the coefficients hold
    ref = np.zeros_like(est)
    for pair in range(4):
        for j in range(bank.PARTS):
            src, d = bank.part_source(pair, j), bank.part_delay(j)
            full = np.zeros(64 * (d + 1))
            full[64 * d :] = quantized[pair, j, :64]
            ref[pair] += canc.linear_reference(dac[src].astype(float), full)
    settled = slice(8 * 64, None)
    err = np.max(np.abs(est[:, settled] - ref[:, settled]))
    print(f"largest difference to direct convolution {err:.3f} ADC LSB")
    assert err <= 2.0


def test_canceller_bench_vectors_agree():
    # the canceller bench's expected filter outputs come from its own model, so
    # this sweep is an independent implementation of the same note
    folder = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "canceller" / "fbank"
    if not folder.exists():
        pytest.fail(f"missing {folder}")

    def words(name):
        return [int(text, 16) for text in (folder / name).read_text().split()]

    def signed(value, width):
        value &= (1 << width) - 1
        return value - (1 << width) if value >> (width - 1) else value

    def unpack_stream(values, blocks, width=16):
        data = np.array(values).reshape(blocks, 4, 64)
        re = np.zeros((blocks, 4, 64), dtype=np.int64)
        im = np.zeros((blocks, 4, 64), dtype=np.int64)
        for pos, slot in enumerate(order):
            re[:, :, slot] = [[signed(v >> width, width) for v in row] for row in data[:, :, pos]]
            im[:, :, slot] = [[signed(v, width) for v in row] for row in data[:, :, pos]]
        return re, im

    def coefficient_set(name):
        re = np.zeros((56, 64), dtype=np.int64)
        im = np.zeros((56, 64), dtype=np.int64)
        for slot, word in enumerate(words(name)):
            for lane in range(56):
                field = (word >> (40 * lane)) & ((1 << 40) - 1)
                re[lane, slot] = signed(field >> 20, 20)
                im[lane, slot] = signed(field, 20)
        return re.reshape(4, 14, 64), im.reshape(4, 14, 64)

    params = dict(line.split() for line in (folder / "params.txt").read_text().splitlines())
    blocks, switch = int(params["blocks"]), int(params["switch"])
    order = words("order.hex")
    tx_re, tx_im = unpack_stream(words("tx.hex"), blocks)
    tx_exp = np.array([signed(v, 8) for v in words("tx_exp.hex")]).reshape(blocks, 4)
    out_re, out_im = unpack_stream(words("out.hex"), blocks, bank.OUT_W)
    out_exp = np.array([signed(v, 8) for v in words("out_exp.hex")]).reshape(blocks, 4)
    ctl = words("ctl.hex")
    sets = [coefficient_set("coef_a.hex"), coefficient_set("coef_b.hex")]

    model = bank.Bank()
    raised = 0
    for b in range(blocks):
        if (ctl[b] >> 24) & 1:
            model.restart()
        # coefficients are unknown in the first sweep, so its output is zero
        active = bank.active_set("5g", (ctl[b] >> 3) & 0xF)
        re, im, exp = model.sweep(tx_re[b], tx_im[b], tx_exp[b], active, forced_zero=b == 0)
        assert np.array_equal(re, out_re[b]) and np.array_equal(im, out_im[b]), f"block {b}"
        assert np.array_equal(exp, out_exp[b]), f"block {b}"
        raised += sum(shift.raised for shift in model.shift)
        # the set written back in this sweep is read by the next one
        model.coef_re[:], model.coef_im[:] = sets[0 if b < switch else 1]
    # the vectors must reach the output shift's level term, not only the previous peak
    print(f"{raised} of {blocks * 4} output shifts raised by the level")
    assert raised > 0


@pytest.mark.parametrize("scenario", ["update", "update_2g5", "reset"])
def test_canceller_launches_follow_active_set(scenario):
    # launch tags and exponents of the canceller bench, against the active set and con_o.exp = 3 - k
    folder = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "canceller" / scenario
    if not folder.exists():
        pytest.fail(f"missing {folder}")
    launches = [int(text, 16) for text in (folder / "con_out.hex").read_text().split()]
    ctl = [int(text, 16) for text in (folder / "ctl.hex").read_text().split()]
    rate = "2g5" if scenario.endswith("2g5") else "5g"
    count = 0
    for block, word in enumerate(launches):
        if not (word >> 42) & 1:
            continue
        part = (word >> 36) & 0xF
        exp = word >> 43
        exp = exp - 32 if exp >= 16 else exp
        assert bank.active_set(rate, (ctl[block] >> 3) & 0xF)[part], f"block {block} partition {part}"
        assert -1 <= exp <= 3, f"block {block} exponent {exp}"
        count += 1
    assert count >= len(launches) // 2


def test_output_shift_level():
    # values worked by hand from the filter bank note, Output exponent
    shift = bank.OutputShift()
    assert shift.next(-7) == 8  # after reset
    peak = 0x2C0000  # leading one at bit 21, then 011: log 8 * (21 - 7) + 3 = 115, width 23
    shift.push(peak, -7)
    assert shift.next(-7) == 6 and shift.level is None  # 23 - 17
    shift.push(peak, -7)
    assert shift.level == 16 * 115
    assert shift.next(-7) == 8 and shift.raised  # floor((1840 + 416) / 128) + 7 - 16
    shift.push(1 << 20, -7)  # a low block, width 22
    assert shift.level == 1840
    assert shift.next(-7) == 8 and shift.raised  # the previous peak alone gives 5
    shift.push(1 << 20, -7)
    assert shift.level == 1840 + ((16 * 104 - 1840) >> 4) == 1829
    assert shift.next(-5) == 6  # a larger sum LSB lowers both terms
    shift.push(0, -7)  # a silent block: the low block before it still enters, then the level holds
    assert shift.level == 1829 + ((16 * 104 - 1829) >> 4) == 1818
    assert shift.next(-7) == 8  # the previous peak alone gives 0
    shift.push(0, -7)
    assert shift.level == 1818 and shift.next(-7) == 8
    shift.clear()
    assert shift.next(-7) == 8 and shift.level is None
