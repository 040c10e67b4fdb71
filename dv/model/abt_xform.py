"""128-point real transform by 64-point complex packing, radix-2^3 structure."""

import numpy as np

POINTS = 128
HALF = 64
SLOTS = 64


def bitrev(index, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (index & 1)
        index >>= 1
    return out


# Position q of a core output carries point SDF_ORDER[q] (bit reversal).
SDF_ORDER = np.array([bitrev(p, 6) for p in range(SLOTS)])
BITREV3 = np.array([bitrev(p, 3) for p in range(8)])

W8 = np.exp(-2j * np.pi * np.arange(4) / 8)
W64 = np.exp(-2j * np.pi * np.outer(np.arange(8), np.arange(8)) / 64)  # [n2, k1]
W128 = np.exp(-2j * np.pi * np.arange(HALF) / POINTS)


def _identity(value):
    return value


def dft8(x, quant):
    """Radix-2 DIF 8-point DFT on the last axis, output in bit-reversed order."""
    # stage 1: span 4, W8 rotations
    a = x[..., :4] + x[..., 4:]
    b = (x[..., :4] - x[..., 4:]) * W8
    y = quant(np.concatenate([a, b], axis=-1))

    # stage 2: span 2, trivial -j
    out = np.empty_like(y)
    for base in (0, 4):
        lo = y[..., base : base + 2]
        hi = y[..., base + 2 : base + 4]
        out[..., base : base + 2] = lo + hi
        out[..., base + 2 : base + 4] = (lo - hi) * np.array([1, -1j])
    y = quant(out)

    # stage 3: span 1
    out = np.empty_like(y)
    out[..., 0::2] = y[..., 0::2] + y[..., 1::2]
    out[..., 1::2] = y[..., 0::2] - y[..., 1::2]
    return quant(out)


def fft64(z, quant=_identity, twiddle=_identity):
    """64-point complex DFT in the 8 x 8 form of a radix-2^3 pipeline.

    n = 8*n1 + n2 and k = k1 + 8*k2. Returns bins in natural order. quant is
    applied after every butterfly stage and twiddle to the general twiddles.
    """
    z = np.asarray(z, dtype=complex)
    grid = z.reshape(z.shape[:-1] + (8, 8))  # [..., n1, n2]

    # first radix-2^3 group over n1
    inner = dft8(np.swapaxes(grid, -1, -2), quant)  # [..., n2, bitrev(k1)]
    inner = inner[..., BITREV3]  # [..., n2, k1]

    # general twiddle
    inner = quant(inner * twiddle(W64))

    # second group over n2
    outer = dft8(np.swapaxes(inner, -1, -2), quant)  # [..., k1, bitrev(k2)]
    outer = outer[..., BITREV3]  # [..., k1, k2]
    return np.swapaxes(outer, -1, -2).reshape(z.shape)  # k = k1 + 8*k2


def ifft64(spec, quant=_identity, twiddle=_identity):
    """Inverse without the 1/64 scale, by conjugation."""
    return np.conj(fft64(np.conj(spec), quant, twiddle))


def pack(x):
    """128 real samples to 64 complex points, re = x[2m], im = x[2m+1]."""
    x = np.asarray(x, dtype=float)
    return x[..., 0::2] + 1j * x[..., 1::2]


def unpack(z):
    out = np.empty(z.shape[:-1] + (POINTS,))
    out[..., 0::2] = z.real
    out[..., 1::2] = z.imag
    return out


def split(zspec):
    """Bins 0..64 of the real input from the packed spectrum.

    Returns 64 slots in bin order, slot 0 = X[0] + j*X[64].
    """
    mirror = np.conj(np.roll(zspec[..., ::-1], 1, axis=-1))  # conj(Z[-k])
    even = 0.5 * (zspec + mirror)
    odd = -0.5j * (zspec - mirror)
    bins = even + W128 * odd
    bins[..., 0] = (even[..., 0] + odd[..., 0]).real + 1j * (even[..., 0] - odd[..., 0]).real
    return bins


def merge(bins):
    """Inverse of split: 64 slots to the packed spectrum."""
    bins = np.asarray(bins, dtype=complex)
    full = np.empty(bins.shape[:-1] + (HALF + 1,), dtype=complex)
    full[..., 0] = bins[..., 0].real
    full[..., HALF] = bins[..., 0].imag
    full[..., 1:HALF] = bins[..., 1:]
    mirror = np.conj(full[..., HALF:0:-1])  # conj(X[64-k]), k = 0..63
    even = 0.5 * (full[..., :HALF] + mirror)
    odd = 0.5 * (full[..., :HALF] - mirror) * np.conj(W128)
    return even + 1j * odd


def rfft128(x, quant=_identity, twiddle=_identity):
    """Forward transform of 128 real samples to 64 slots in bin order."""
    return split(fft64(pack(x), quant, twiddle))


def irfft128(slots, quant=_identity, twiddle=_identity):
    """Inverse of rfft128, with the 1/128 scale."""
    return unpack(ifft64(merge(slots), quant, twiddle)) / HALF


def slots_to_bins(slots):
    """64 slots (slot 0 packed) to the 65 bins of numpy.fft.rfft."""
    slots = np.asarray(slots)
    out = np.empty(slots.shape[:-1] + (HALF + 1,), dtype=complex)
    out[..., 0] = slots[..., 0].real
    out[..., HALF] = slots[..., 0].imag
    out[..., 1:HALF] = slots[..., 1:]
    return out


def bins_to_slots(bins):
    bins = np.asarray(bins)
    out = np.array(bins[..., :HALF], dtype=complex)
    out[..., 0] = bins[..., 0].real + 1j * bins[..., HALF].real
    return out


def to_sdf_order(slots):
    return np.asarray(slots)[..., SDF_ORDER]


def from_sdf_order(slots):
    out = np.empty_like(slots)
    out[..., SDF_ORDER] = slots
    return out


# BIT-TRUE PATH (transform unit note)
STREAM_W = 16
INTERNAL_FRAC = 2  # bits below the stream LSB inside a path
W8_CONST = 46341
TWIDDLE_FRAC = 14


def _round(value, shift):
    """Half-up rounding of value / 2^shift."""
    return (np.asarray(value, dtype=np.int64) + (1 << (shift - 1))) >> shift


def _sat(value, width=STREAM_W):
    limit = 1 << (width - 1)
    return np.clip(value, -limit, limit - 1)


def _slot_bins():
    first, second = [0], [32]
    for j in range(1, 32):
        if j < 16:
            first.append(32 - 2 * j)
            second.append(32 + 2 * j)
        else:
            first.append(2 * (j - 16) + 1)
            second.append(63 - 2 * (j - 16))
    order = np.empty(SLOTS, dtype=int)
    order[0::2] = first
    order[1::2] = second
    return order


# Slot s of a spectrum stream holds bin SLOT_BIN[s]; slot 0 also holds bin 64.
SLOT_BIN = _slot_bins()

_E = np.outer(np.arange(8), np.arange(8))  # [n2, k1]
W64_RE = np.floor(np.cos(2 * np.pi * _E / 64) * 2**TWIDDLE_FRAC + 0.5).astype(np.int64)
W64_IM = np.floor(-np.sin(2 * np.pi * _E / 64) * 2**TWIDDLE_FRAC + 0.5).astype(np.int64)
_K = np.arange(HALF)
SPLIT_RE = np.floor(-np.sin(2 * np.pi * _K / POINTS) * 2**TWIDDLE_FRAC + 0.5).astype(np.int64)
SPLIT_IM = np.floor(-np.cos(2 * np.pi * _K / POINTS) * 2**TWIDDLE_FRAC + 0.5).astype(np.int64)


def _butterfly(pr, pi, qr, qi):
    return (pr + qr + 1) >> 1, (pi + qi + 1) >> 1, (pr - qr + 1) >> 1, (pi - qi + 1) >> 1


def _w8(re, im):
    return _round((re + im) * W8_CONST, 16), _round((im - re) * W8_CONST, 16)


def _dft8_int(re, im, stages=None):
    """Three rounded DIF butterflies on the last axis, output bit-reversed. stages, a list,
    takes the words after each butterfly and rotation."""
    re, im = re.copy(), im.copy()
    if stages is None:
        stages = []

    # first butterfly, difference m = 2b + c rotated by W8^m
    sr, si, dr, di = _butterfly(re[..., :4], im[..., :4], re[..., 4:], im[..., 4:])
    r1, i1 = _w8(dr[..., 1], di[..., 1])
    r2, i2 = di[..., 2], -dr[..., 2]
    r3, i3 = _w8(di[..., 3], -dr[..., 3])
    stages += [sr, si, dr, di]
    dr = np.stack([dr[..., 0], r1, r2, r3], axis=-1)
    di = np.stack([di[..., 0], i1, i2, i3], axis=-1)
    stages += [dr, di]
    re = np.concatenate([sr, dr], axis=-1)
    im = np.concatenate([si, di], axis=-1)

    # second butterfly, -j on the outputs with both bits set
    out_re, out_im = np.empty_like(re), np.empty_like(im)
    for base in (0, 4):
        a, b = slice(base, base + 2), slice(base + 2, base + 4)
        sr, si, dr, di = _butterfly(re[..., a], im[..., a], re[..., b], im[..., b])
        out_re[..., a], out_im[..., a] = sr, si
        out_re[..., base + 2], out_im[..., base + 2] = dr[..., 0], di[..., 0]
        out_re[..., base + 3], out_im[..., base + 3] = di[..., 1], -dr[..., 1]
    re, im = out_re, out_im
    stages += [re, im]

    # third butterfly
    out_re, out_im = np.empty_like(re), np.empty_like(im)
    sr, si, dr, di = _butterfly(re[..., 0::2], im[..., 0::2], re[..., 1::2], im[..., 1::2])
    out_re[..., 0::2], out_im[..., 0::2] = sr, si
    out_re[..., 1::2], out_im[..., 1::2] = dr, di
    stages += [out_re, out_im]
    return out_re, out_im


def _track(peaks, key, *parts):
    """Largest magnitude of each block's components, kept in peaks[key] (8 x 8 grids)."""
    if peaks is None:
        return
    largest = np.max([np.abs(part).max(axis=(-2, -1)) for part in parts], axis=0)
    peaks[key] = largest if key not in peaks else np.maximum(peaks[key], largest)


def _dft8_tracked(re, im, peaks):
    if peaks is None:
        return _dft8_int(re, im)
    stages = []
    out = _dft8_int(re, im, stages)
    _track(peaks, "core", *stages)
    return out


def core_int(re, im, peaks=None):
    """Bit-true 64-point core: DFT / 64 in natural bin order.

    peaks, a dict, takes the largest component of every block at the core input
    ("core_in") and after any butterfly, rotation or twiddle ("core")."""
    shape = re.shape
    grid_re = np.swapaxes(np.asarray(re, dtype=np.int64).reshape(shape[:-1] + (8, 8)), -1, -2)
    grid_im = np.swapaxes(np.asarray(im, dtype=np.int64).reshape(shape[:-1] + (8, 8)), -1, -2)
    _track(peaks, "core_in", grid_re, grid_im)

    # first group over n1, then W64^(n2 k1)
    ar, ai = _dft8_tracked(grid_re, grid_im, peaks)
    ar, ai = ar[..., BITREV3], ai[..., BITREV3]  # [n2, k1]
    tr = _round(W64_RE * ar - W64_IM * ai, TWIDDLE_FRAC)
    ti = _round(W64_RE * ai + W64_IM * ar, TWIDDLE_FRAC)
    _track(peaks, "core", tr, ti)

    # second group over n2
    br, bi = _dft8_tracked(np.swapaxes(tr, -1, -2), np.swapaxes(ti, -1, -2), peaks)  # [k1, bitrev(k2)]
    br, bi = br[..., BITREV3], bi[..., BITREV3]
    out_re = np.swapaxes(br, -1, -2).reshape(shape)
    out_im = np.swapaxes(bi, -1, -2).reshape(shape)
    return out_re, out_im


def forward_int(re, im, exp, fine=False):
    """Forward job: 64 input points (re = x[2m], im = x[2m+1]) to 64 slots.

    Returns slot-order data (re, im) and the output exponent. fine keeps the two fraction
    bits with the exponent two lower, as the restore FFTs do.
    """
    shift = 2 if fine else 4
    zr, zi = core_int(np.asarray(re, dtype=np.int64) << INTERNAL_FRAC, np.asarray(im, dtype=np.int64) << INTERNAL_FRAC)
    out_re = np.zeros(zr.shape, dtype=np.int64)
    out_im = np.zeros(zi.shape, dtype=np.int64)

    # period 0
    out_re[..., 0] = _sat(_round(2 * (zr[..., 0] + zi[..., 0]), shift))
    out_im[..., 0] = _sat(_round(2 * (zr[..., 0] - zi[..., 0]), shift))
    out_re[..., 1] = _sat(_round(2 * zr[..., 32], shift))
    out_im[..., 1] = _sat(_round(-2 * zi[..., 32], shift))

    # periods 1..31, bins k and 64 - k
    for j in range(1, 32):
        k = SLOT_BIN[2 * j]
        ar, ai, br, bi = zr[..., k], zi[..., k], zr[..., 64 - k], zi[..., 64 - k]
        big_ar, big_ai = ar + br, ai - bi
        big_br, big_bi = ar - br, ai + bi
        tr = _round(SPLIT_RE[k] * big_br - SPLIT_IM[k] * big_bi, TWIDDLE_FRAC)
        ti = _round(SPLIT_RE[k] * big_bi + SPLIT_IM[k] * big_br, TWIDDLE_FRAC)
        out_re[..., 2 * j] = _sat(_round(big_ar + tr, shift))
        out_im[..., 2 * j] = _sat(_round(big_ai + ti, shift))
        out_re[..., 2 * j + 1] = _sat(_round(big_ar - tr, shift))
        out_im[..., 2 * j + 1] = _sat(_round(-(big_ai - ti), shift))
    return out_re, out_im, np.asarray(exp) + (5 if fine else 7)


def inverse_int(re, im, exp, flip=False, fine=False, core_drop=0, peaks=None, clipped=None):
    """Inverse job: 64 slots in slot order to time points m = 0..63 (natural
    order; the stream sends point bitrev6(q) at position q). flip applies the
    (-1)^k of the output IFFT, and fine keeps the two fraction bits with the
    exponent two lower.

    core_drop rounds the merge result by that many bits before the core, with
    the exponent that much higher, and peaks, a dict, takes the largest
    component of each block inside the core (core_int) and before the output
    saturation ("out"). clipped, a dict, takes which real ("re") and imaginary
    ("im") fine outputs saturate. None of these is part of the design."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    zr = np.zeros(re.shape, dtype=np.int64)
    zi = np.zeros(im.shape, dtype=np.int64)

    # period 0
    zr[..., 0] = re[..., 0] + im[..., 0]
    zi[..., 0] = re[..., 0] - im[..., 0]
    zr[..., 32] = 2 * re[..., 1]
    zi[..., 32] = -2 * im[..., 1]

    # periods 1..31
    for j in range(1, 32):
        k = SLOT_BIN[2 * j]
        ar, ai, br, bi = re[..., 2 * j], im[..., 2 * j], re[..., 2 * j + 1], im[..., 2 * j + 1]
        sr, si = ar + br, ai - bi
        dr, di = ar - br, ai + bi
        ur, ui = SPLIT_RE[k], -SPLIT_IM[k]
        rr = _round(ur * dr - ui * di, TWIDDLE_FRAC)
        ri = _round(ur * di + ui * dr, TWIDDLE_FRAC)
        sign = -1 if (flip and k % 2) else 1
        zr[..., k], zi[..., k] = sign * (sr + rr), sign * (si + ri)
        zr[..., 64 - k], zi[..., 64 - k] = sign * (sr - rr), -sign * (si - ri)

    if core_drop:
        zr, zi = _round(zr, core_drop), _round(zi, core_drop)
        exp = np.asarray(exp) + core_drop

    # swap, forward core, swap back
    vr, vi = core_int(zi, zr, peaks)
    if fine:
        if peaks is not None:
            _track(peaks, "out", vr.reshape(vr.shape[:-1] + (8, 8)), vi.reshape(vi.shape[:-1] + (8, 8)))
        if clipped is not None:
            clipped["re"], clipped["im"] = vi != _sat(vi), vr != _sat(vr)
        return _sat(vi), _sat(vr), np.asarray(exp) - 1
    return _sat(_round(vi, 2)), _sat(_round(vr, 2)), np.asarray(exp) + 1


def inverse_word_gains(scale=1 << 24, fine=False):
    """Every merge and core word of an inverse job with (-1)^k, driven by one input component
    at a time at scale: [input component, word], the real components first and the merge
    words first. Not part of the design."""
    global _track
    words = []

    def keep(peaks, key, *parts):
        if key != "out":
            words.append(np.concatenate([np.asarray(part, dtype=np.int64).ravel() for part in parts]))

    saved, _track = _track, keep
    try:
        columns = []
        for component in range(2 * SLOTS):
            re = np.zeros((1, SLOTS), dtype=np.int64)
            im = np.zeros((1, SLOTS), dtype=np.int64)
            (re if component < SLOTS else im)[0, component % SLOTS] = scale
            words.clear()
            inverse_int(re, im, np.zeros(1, dtype=int), flip=True, fine=fine, peaks={})
            columns.append(np.concatenate(words))
    finally:
        _track = saved
    return np.array(columns)


def slots_to_bin_order(re, im):
    """Slot-order spectrum to 64 slots in bin order (slot 0 packed)."""
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    out_re[..., SLOT_BIN] = re
    out_im[..., SLOT_BIN] = im
    return out_re, out_im


def bin_order_to_slots(re, im):
    return np.asarray(re)[..., SLOT_BIN], np.asarray(im)[..., SLOT_BIN]


def from_slot_order(slots):
    """Complex slot-order spectrum to bin order (slot 0 packed)."""
    out = np.empty_like(slots)
    out[..., SLOT_BIN] = slots
    return out
