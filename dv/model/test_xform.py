"""Transform structure against numpy.fft."""

import numpy as np
import pytest

import abt_xform as xf

TOL = 1e-9


def vectors(rng):
    out = [np.eye(64)[k] for k in (0, 1, 31, 63)]
    out.append(np.ones(64))
    out.append(np.where(np.arange(64) % 2, -1.0, 1.0))
    out.extend(rng.normal(size=64) + 1j * rng.normal(size=64) for _ in range(20))
    return np.array(out)


def test_fft64_matches_numpy():
    z = vectors(np.random.default_rng(21))
    assert np.max(np.abs(xf.fft64(z) - np.fft.fft(z, axis=-1))) < TOL


def test_ifft64_matches_numpy():
    z = vectors(np.random.default_rng(22))
    assert np.max(np.abs(xf.ifft64(z) - 64 * np.fft.ifft(z, axis=-1))) < TOL


def test_sdf_order_is_bit_reversal():
    assert sorted(xf.SDF_ORDER) == list(range(64))
    assert all(xf.SDF_ORDER[xf.SDF_ORDER[p]] == p for p in range(64))
    assert list(xf.SDF_ORDER[:4]) == [0, 32, 16, 48]
    spec = np.arange(64) + 0j
    assert np.array_equal(xf.from_sdf_order(xf.to_sdf_order(spec)), spec)


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_real_transform_matches_numpy(seed):
    rng = np.random.default_rng(seed)
    x = rng.integers(-512, 512, size=(16, 128)).astype(float)
    slots = xf.rfft128(x)
    expected = np.fft.rfft(x, axis=-1)
    assert np.max(np.abs(xf.slots_to_bins(slots) - expected)) < TOL * 1e3

    # bins 0 and 64 share slot 0
    assert np.allclose(slots[:, 0].real, x.sum(axis=-1))
    assert np.allclose(slots[:, 0].imag, (x * (-1.0) ** np.arange(128)).sum(axis=-1))


def test_packing_follows_the_stream_format():
    x = np.arange(128.0)
    z = xf.pack(x)
    assert z[0] == 0 + 1j and z[63] == 126 + 127j
    assert np.array_equal(xf.unpack(z), x)


def test_inverse_real_transform_round_trip():
    rng = np.random.default_rng(5)
    x = rng.normal(size=(8, 128))
    assert np.max(np.abs(xf.irfft128(xf.rfft128(x)) - x)) < TOL
    bins = np.fft.rfft(x, axis=-1)
    assert np.max(np.abs(xf.irfft128(xf.bins_to_slots(bins)) - np.fft.irfft(bins, 128, axis=-1))) < TOL


def test_stage_hook_sees_every_stage():
    calls = []

    def count(value):
        calls.append(value.shape)
        return value

    xf.fft64(np.ones(64), quant=count)
    assert len(calls) == 7  # three stages, the twiddle, three stages


# BIT-TRUE PATH
def test_slot_order_table():
    assert list(xf.SLOT_BIN[:8]) == [0, 32, 30, 34, 28, 36, 26, 38]
    assert list(xf.SLOT_BIN[30:34]) == [2, 62, 1, 63]
    assert list(xf.SLOT_BIN[-2:]) == [31, 33]
    assert sorted(xf.SLOT_BIN[1:]) == list(range(1, 64))
    # each period holds bins k and 64 - k
    assert all(xf.SLOT_BIN[2 * j] + xf.SLOT_BIN[2 * j + 1] == 64 for j in range(1, 32))


def numpy_forward(samples, exp_in, exp_out):
    spec = np.fft.rfft(samples.astype(float), axis=-1) * 2.0 ** (exp_in - exp_out)
    slots = xf.bins_to_slots(spec)
    return slots[..., xf.SLOT_BIN]


def test_bit_true_forward_within_the_precision_of_the_note():
    rng = np.random.default_rng(51)
    x = rng.integers(-32768, 32768, size=(200, 128))
    re, im, exp = xf.forward_int(x[:, 0::2], x[:, 1::2], 0)
    assert exp == 7
    err = (re + 1j * im) - numpy_forward(x, 0, 7)
    worst = max(np.max(np.abs(err.real)), np.max(np.abs(err.imag)))
    rms = np.sqrt(np.mean(np.abs(err) ** 2) / 2)
    print(f"forward: worst {worst:.2f} LSB, rms {rms:.2f} LSB")
    assert worst <= 5 and rms <= 1


def test_bit_true_fine_forward_of_a_restore_record():
    """Restore input: 64 taps at 12 bits shifted left by 4, then 64 zeros, with the magnitude
    sum under 2^19 that the capture keeps. The fine output must not saturate and must gain
    on the coarse one against numpy."""
    rng = np.random.default_rng(54)
    taps = np.zeros((200, 128), dtype=np.int64)
    taps[:, :64] = rng.integers(-2048, 2048, size=(200, 64))
    taps[:100, 1:64] //= 64  # a leading impulse and a small tail
    scale = np.sum(np.abs(taps) * 16, axis=-1, keepdims=True)
    taps = np.where(scale >= 1 << 19, taps * ((1 << 19) - 1) // scale, taps)
    x = taps * 16
    re, im, exp = xf.forward_int(x[:, 0::2], x[:, 1::2], 0, fine=True)
    assert exp == 5
    assert np.max(np.abs(re)) < 1 << 14 and np.max(np.abs(im)) < 1 << 14
    err = (re + 1j * im) - numpy_forward(x, 0, 5)
    coarse_re, coarse_im, _ = xf.forward_int(x[:, 0::2], x[:, 1::2], 0)
    coarse = 4 * (coarse_re + 1j * coarse_im) - numpy_forward(x, 0, 5)
    rms = np.sqrt(np.mean(np.abs(err) ** 2) / 2)
    rms_coarse = np.sqrt(np.mean(np.abs(coarse) ** 2) / 2)
    print(f"fine forward: rms {rms:.2f} LSB, coarse {rms_coarse:.2f} LSB of the fine output")
    assert rms <= 1 and rms < rms_coarse / 2


@pytest.mark.parametrize("flip", [False, True])
def test_bit_true_inverse_within_the_precision_of_the_note(flip):
    rng = np.random.default_rng(52)
    slots = rng.integers(-32768, 32768, size=(200, 64)) + 1j * rng.integers(-32768, 32768, size=(200, 64))
    re, im, exp = xf.inverse_int(slots.real.astype(np.int64), slots.imag.astype(np.int64), 0, flip)
    assert exp == 1
    bins = xf.slots_to_bins(xf.from_slot_order(slots))
    if flip:
        bins = bins * (-1.0) ** np.arange(65)
    expected = np.fft.irfft(bins, 128, axis=-1) / 2
    err = (re + 1j * im) - (expected[:, 0::2] + 1j * expected[:, 1::2])
    worst = max(np.max(np.abs(err.real)), np.max(np.abs(err.imag)))
    rms = np.sqrt(np.mean(np.abs(err) ** 2) / 2)
    print(f"inverse flip={flip}: worst {worst:.2f} LSB, rms {rms:.2f} LSB")
    assert worst <= 5 and rms <= 1


def test_core_is_the_dft_over_64():
    rng = np.random.default_rng(53)
    z = rng.integers(-(1 << 17), 1 << 17, size=(50, 64)) + 1j * rng.integers(-(1 << 17), 1 << 17, size=(50, 64))
    re, im = xf.core_int(z.real.astype(np.int64), z.imag.astype(np.int64))
    err = (re + 1j * im) - np.fft.fft(z, axis=-1) / 64
    assert np.max(np.abs(err)) < 4


def test_committed_path_vectors_are_current(tmp_path):
    import gen_xform_vectors

    fresh = tmp_path / "vectors.txt"
    gen_xform_vectors.main(["gen", str(fresh)])
    assert fresh.read_text() == gen_xform_vectors.OUT.read_text()


def test_fine_inverse_keeps_two_more_bits():
    rng = np.random.default_rng(54)
    slots = rng.integers(-4000, 4000, size=(50, 64)) + 1j * rng.integers(-4000, 4000, size=(50, 64))
    re, im = slots.real.astype(np.int64), slots.imag.astype(np.int64)
    plain_re, plain_im, plain_exp = xf.inverse_int(re, im, 3, flip=True)
    fine_re, fine_im, fine_exp = xf.inverse_int(re, im, 3, flip=True, fine=True)
    assert fine_exp == plain_exp - 2
    assert np.array_equal((fine_re + 2) >> 2, plain_re)
    assert np.array_equal((fine_im + 2) >> 2, plain_im)


def test_fine_inverse_flags_saturated_points():
    # the plain output (v + 2) >> 2 never saturates here, so it places v within 4p - 2 .. 4p + 1
    rng = np.random.default_rng(61)
    re = rng.integers(-131000, 131000, size=(200, 64))
    im = rng.integers(-131000, 131000, size=(200, 64))
    plain_re, plain_im, _ = xf.inverse_int(re, im, 0, flip=True)
    flags = {}
    fine_re, fine_im, _ = xf.inverse_int(re, im, 0, flip=True, fine=True, clipped=flags)
    for plain, fine, flag in ((plain_re, fine_re, flags["re"]), (plain_im, fine_im, flags["im"])):
        assert np.abs(plain).max() < 32767
        over = (4 * plain - 2 > 32767) | (4 * plain + 1 < -32768)
        under = (4 * plain + 1 <= 32767) & (4 * plain - 2 >= -32768)
        assert np.all(flag[over]) and not np.any(flag[under])
        assert np.all((fine[flag] == 32767) | (fine[flag] == -32768))
        assert 0 < flag.sum() < flag.size


def test_output_path_core_range():
    # worst case of every merge and core word over inputs inside +-(2^17 - 32), from the
    # coefficient magnitudes of each word (roundings left out), against the 20-bit core
    limit = (1 << 17) - 32
    scale = 1 << 24
    columns = xf.inverse_word_gains(scale, fine=True)
    worst = limit * np.abs(np.array(columns, dtype=float) / scale).sum(axis=0)
    merge, core = worst[: 2 * xf.SLOTS].max(), worst[2 * xf.SLOTS :].max()
    print(f"largest merge word {merge:.0f}, largest core word {core:.0f}")
    assert 4 * limit - 512 < merge < (1 << 19) - 64
    assert core < merge
