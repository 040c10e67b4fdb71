#!/usr/bin/env python3
"""Writes the stimulus and expected values of the canceller unit benches.

Run from the repository root: python3 dv/unit/canceller/gen_vectors.py
Output goes to dv/tests/cases/canceller/<scenario>/.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import canc_model as cm  # noqa: E402

OUT_DIR = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "canceller"

# stream order of every spectrum: 6-bit bit reversal
ORDER = [int(f"{pos:06b}"[::-1], 2) for pos in range(cm.SLOTS)]

RES_STREAMS = 8
FNV_START = 0x811C9DC5
FNV_PRIME = 0x01000193


def fnv(chunks, start=FNV_START):
    value = start
    for chunk in chunks:
        value = ((value * FNV_PRIME) & 0xFFFFFFFF) ^ (chunk & 0xFFFFFFFF)
    return value


def pack(re, im, width):
    mask = (1 << width) - 1
    return ((re & mask) << width) | (im & mask)


def write_hex(path, values, digits):
    path.write_text("".join(f"{v & ((1 << (4 * digits)) - 1):0{digits}x}\n" for v in values))


def coef_word(coef, slot):
    word = 0
    for lane in range(cm.LANES):
        re, im = coef[lane][slot]
        word |= pack(re, im, cm.COEF_W) << (2 * cm.COEF_W * lane)
    return word


def random_spectra(rng, blocks, scale):
    return rng.integers(-scale, scale, size=(blocks, cm.PAIRS, cm.SLOTS, 2), dtype=np.int64)


def constraint_result(con):
    """Spectrum of taps 64..127 of the launched coefficients, as the transform returns it."""
    data = con["data"]
    scale = 2.0 ** con["exp"]
    bins = np.zeros(cm.BINS, dtype=complex)
    bins[0] = data[0][0] * scale
    bins[64] = data[0][1] * scale
    for slot in range(1, cm.SLOTS):
        bins[slot] = complex(data[slot][0], data[slot][1]) * scale
    taps = np.fft.irfft(bins, 128)
    taps[:64] = 0.0
    back = np.fft.rfft(taps)
    peak = max(np.max(np.abs(back.real)), np.max(np.abs(back.imag)), 1e-30)
    exponent = int(np.ceil(np.log2(peak / 32000.0)))
    exponent = max(min(exponent, 15 - cm.CON_EXP_BIAS), -16 - cm.CON_EXP_BIAS)
    unit = 2.0 ** exponent
    out = [None] * cm.SLOTS
    out[0] = (int(round(back[0].real / unit)), int(round(back[64].real / unit)))
    for slot in range(1, cm.SLOTS):
        out[slot] = (int(round(back[slot].real / unit)), int(round(back[slot].imag / unit)))
    return out, exponent + cm.CON_EXP_BIAS


def ctl_word(ctl):
    freeze = sum(1 << pair for pair in range(cm.PAIRS) if ctl["freeze"][pair])
    restore = ctl.get("restore")
    job = 1 << 25 | 8 * restore["group"] << 26 if restore else 0
    if ctl.get("capture", False):
        job = ctl["capture_lane"] << 26
    return (job | int(ctl.get("restart", False)) << 24 | int(ctl.get("capture", False)) << 23
            | int(ctl["echo_adapt"]) << 22 | int(ctl["next_adapt"]) << 21
            | ctl["mu_echo"] << 16 | ctl["mu_next"] << 11 | freeze << 7
            | ctl["echo_parts"] << 3)


def write_common(folder, tx, tx_exp, ctls):
    blocks = len(ctls)
    write_hex(folder / "order.hex", ORDER, 2)
    words = [ctl_word(c) for c in ctls]
    write_hex(folder / "ctl.hex", words, 8 if max(words) >> 28 else 7)
    write_hex(folder / "tx.hex",
              [pack(int(tx[b, p, ORDER[pos], 0]), int(tx[b, p, ORDER[pos], 1]), cm.XF_W)
               for b in range(blocks) for p in range(cm.PAIRS) for pos in range(cm.SLOTS)], 8)
    write_hex(folder / "tx_exp.hex",
              [tx_exp[b][p] for b in range(blocks) for p in range(cm.PAIRS)], 2)


def write_filter_expect(folder, results):
    # the bench checks the output saturation at both ends in every scenario
    outputs = np.concatenate([r["out"].ravel() for r in results])
    assert outputs.max() == cm.OUT_LIMIT and outputs.min() == -cm.OUT_LIMIT, folder
    write_hex(folder / "out.hex",
              [pack(int(r["out"][p, ORDER[pos], 0]), int(r["out"][p, ORDER[pos], 1]), cm.OUT_W)
               for r in results for p in range(cm.PAIRS) for pos in range(cm.SLOTS)], 9)
    write_hex(folder / "out_exp.hex", [r["out_exp"][p] for r in results for p in range(cm.PAIRS)], 2)
    hashes = []
    for r in results:
        chunks = []
        for pos in range(cm.SLOTS):
            for p in range(cm.PAIRS):
                for d in range(cm.FDL_TAPS):
                    x = r["fdl"][p][d][ORDER[pos]]
                    chunks.append(pack(int(x[0]), int(x[1]), cm.SPEC_W))
        for p in range(cm.PAIRS):
            for d in range(cm.FDL_TAPS):
                chunks.append(r["fdl_exp"][p][d] & 0x1F)
        hashes.append(fnv(chunks))
    write_hex(folder / "fdl_hash.hex", hashes, 8)


def fbank_scenario(rng):
    """Filter bank alone, coefficients loaded through the write port."""
    blocks = 14
    tx = random_spectra(rng, blocks, 1 << 15)
    tx_exp = rng.integers(-3, 5, size=(blocks, cm.PAIRS)).tolist()
    sets = []
    for _ in range(2):
        coef = [[(int(rng.integers(-(1 << 19), 1 << 19)), int(rng.integers(-(1 << 19), 1 << 19)))
                 for _ in range(cm.SLOTS)] for _ in range(cm.LANES)]
        sets.append(coef)
    switch = 7
    ctls = []
    for b in range(blocks):
        ctls.append({"echo_adapt": False, "next_adapt": False, "mu_echo": 0, "mu_next": 0,
                     "freeze": [False] * 4, "echo_parts": 5 if b < 9 else 8,
                     "restart": b == 11})
    model = cm.Canceller()
    results = []
    for b in range(blocks):
        results.append(model.sweep(b % cm.EPOCH_MOD, tx[b], tx_exp[b], ctls[b],
                                   write=sets[0] if b < switch else sets[1]))
    folder = OUT_DIR / "fbank"
    folder.mkdir(parents=True, exist_ok=True)
    write_common(folder, tx, tx_exp, ctls)
    write_filter_expect(folder, results)
    for index, coef in enumerate(sets):
        write_hex(folder / f"coef_{'ab'[index]}.hex",
                  [coef_word(coef, slot) for slot in range(cm.SLOTS)], 560)
    (folder / "params.txt").write_text(f"blocks {blocks}\nswitch {switch}\nreset -1\nperiod 64\n"
                                       "rate_2g5 0\n")


def run_update(name, rng, blocks, ctls, events):
    """Filter bank and update together, with the error and constraint streams from the bench.

    events may hold missing_error, wrong_epoch_error, wrong_epoch_launch, wrong_part_launch
    and reset (a block cut by a reset in mid-block; the model restarts after it). A control
    entry may hold a restore job: the group of eight lanes, and per stream the exponent and
    the data of every slot, which enter with the sweep of that block.
    """
    tx = random_spectra(rng, blocks, 1 << 15)
    tx_exp = rng.integers(0, 4, size=(blocks, cm.PAIRS)).tolist()
    err = random_spectra(rng, blocks, 1 << 14)
    err_exp = rng.integers(-2, 3, size=(blocks, cm.PAIRS)).tolist()
    reset = events.get("reset", -1)

    model = cm.Canceller()
    results = []
    err_info, err_data, err_exps = [], [], []
    con_info, con_data = [], []
    res_info, res_data, res_exps = [], [], []
    launches = {}
    for b in range(blocks):
        job = ctls[b].get("restore")
        restore = {}
        # Streams tagged with the epoch of a job that is no longer kept are dropped.
        epoch = job.get("epoch", b) if job else b
        res_info.append(0 if job is None else 1 << 7 | job["group"] << 4 | epoch % cm.EPOCH_MOD)
        for stream in range(RES_STREAMS):
            data = job["data"][stream] if job else [(0, 0)] * cm.SLOTS
            exp = job["exp"][stream] if job else 0
            res_exps.append(exp)
            res_data.extend(pack(*data[ORDER[pos]], cm.XF_W) for pos in range(cm.SLOTS))
            lane = 8 * job["group"] + stream if job else cm.LANES
            if lane < cm.LANES and epoch == b:
                restore[lane] = [(cm.res_scale(re, exp), cm.res_scale(im, exp)) for re, im in data]
        if b == reset:
            model = cm.Canceller()
            results.append(None)
        else:
            r = model.sweep(b % cm.EPOCH_MOD, tx[b], tx_exp[b], ctls[b], restore=restore)
            results.append(r)
            if r["con"] is not None:
                launches[b] = r["con"]

        # error block m, delivered one block before the sweep that uses it
        m = b - (cm.update_delay(ctls[b].get("rate_2g5", False)) - 1)
        send = m >= 0 and m != events.get("missing_error")
        tag = (m + 1 if m == events.get("wrong_epoch_error") else m) % cm.EPOCH_MOD
        err_info.append(int(send) << 4 | (tag & 0xF))
        for p in range(cm.PAIRS):
            err_exps.append(err_exp[max(m, 0)][p] if send else 0)
            for pos in range(cm.SLOTS):
                e = err[max(m, 0), p, ORDER[pos]] if send else (0, 0)
                err_data.append(pack(int(e[0]), int(e[1]), cm.XF_W))
        if send:
            model.error_block(tag, err[m], err_exp[m])

        # constraint result of launch n = b - 2, returned in this block
        n = b - 2
        if n in launches:
            con = launches[n]
            data, exponent = constraint_result(con)
            # Every third result takes a small exponent, so the merge shifts right by 8 to 15.
            if n % 3 == 1:
                exponent = -16 + n % 8
            epoch = n % cm.EPOCH_MOD
            if n == events.get("wrong_epoch_launch"):
                epoch = (n + cm.IN_FLIGHT) % cm.EPOCH_MOD
            part = con["part"]
            if n == events.get("wrong_part_launch"):
                part = (part + 1) % cm.PARTS
            tag = {"kind": "con_fft", "pair": con["pair"], "part": part, "epoch": epoch}
            model.con_result(tag, data, exponent)
            con_info.append(1 << 19 | con["pair"] << 17 | part << 13 | epoch << 9
                            | (exponent & 0x1F))
            con_data.extend(pack(data[ORDER[pos]][0], data[ORDER[pos]][1], cm.XF_W)
                            for pos in range(cm.SLOTS))
        else:
            con_info.append(0)
            con_data.extend([0] * cm.SLOTS)

    # the block cut by the reset is not checked, its entries are placeholders
    blank = {"out": np.zeros((cm.PAIRS, cm.SLOTS, 2), dtype=np.int64), "out_exp": [0] * cm.PAIRS,
             "fdl": [[np.zeros((cm.SLOTS, 2), dtype=np.int64)] * cm.FDL_TAPS] * cm.PAIRS,
             "fdl_exp": [[0] * cm.FDL_TAPS] * cm.PAIRS, "coef": [[(0, 0)] * cm.SLOTS] * cm.LANES,
             "con": None, "recip": [None] * cm.BINS, "launch": None, "merge": None}
    results = [blank if r is None else r for r in results]

    folder = OUT_DIR / name
    folder.mkdir(parents=True, exist_ok=True)
    write_common(folder, tx, tx_exp, ctls)
    write_filter_expect(folder, results)
    write_hex(folder / "err_info.hex", err_info, 2)
    write_hex(folder / "err.hex", err_data, 8)
    write_hex(folder / "err_exp.hex", err_exps, 2)
    write_hex(folder / "con_info.hex", con_info, 5)
    write_hex(folder / "con.hex", con_data, 8)
    has_restore = any(res_info)
    if has_restore:
        write_hex(folder / "res_info.hex", res_info, 2)
        write_hex(folder / "res.hex", res_data, 8)
        write_hex(folder / "res_exp.hex", res_exps, 2)

    coef_hash = []
    for r in results:
        for lane in range(cm.LANES):
            chunks = []
            for pos in range(cm.SLOTS):
                value = pack(*r["coef"][lane][ORDER[pos]], cm.COEF_W)
                chunks += [value & 0xFFFFFFFF, value >> 32]
            coef_hash.append(fnv(chunks))
    write_hex(folder / "coef_hash.hex", coef_hash, 8)
    write_capture(folder, results, ctls)
    write_hex(folder / "coef_final.hex",
              [coef_word(results[-1]["coef"], slot) for slot in range(cm.SLOTS)], 560)

    con_out = []
    for r in results:
        con = r["con"]
        if con is None:
            con_out.append(0)
            continue
        chunks = [pack(*con["data"][ORDER[pos]], cm.XF_W) for pos in range(cm.SLOTS)]
        exp = (con["exp"] + cm.CON_EXP_BIAS) & 0x1F
        con_out.append(exp << 43 | 1 << 42 | con["pair"] << 40 | con["part"] << 36
                       | con["epoch"] << 32 | fnv(chunks))
    write_hex(folder / "con_out.hex", con_out, 12)

    recip = []
    for r in results:
        for b in range(cm.BINS):
            entry = r["recip"][b]
            recip.append((1 << 21) if entry is None else (entry[0] << 5 | entry[1]))
    write_hex(folder / "recip.hex", recip, 6)
    rate_2g5 = int(any(ctl.get("rate_2g5", False) for ctl in ctls))
    period = 128 if rate_2g5 else 64
    (folder / "params.txt").write_text(f"blocks {blocks}\nreset {reset}\nperiod {period}\n"
                                       f"rate_2g5 {rate_2g5}\n"
                                       + ("restore 1\n" if has_restore else ""))
    return results, launches


CAP_BLOCKS = 2  # capture blocks written for the bench
CAP_UNMEASURED = 20  # width taken for a lane that the sweep before did not measure


def signed_width(values):
    width = 1
    for value in values:
        while not -(1 << (width - 1)) <= value < (1 << (width - 1)):
            width += 1
    return width


def capture_stream(coef, width):
    """Capture words of one lane in sweep order, scaled by the given peak width."""
    words = []
    for pos in range(cm.SLOTS):
        parts = [cm.sat(((int(v) << cm.XF_W) + (1 << (width - 1))) >> width, cm.XF_W)
                 for v in coef[ORDER[pos]]]
        words.append(pack(parts[0], parts[1], cm.XF_W))
    return words, width + cm.CON_EXP_BIAS - cm.COEF_FRAC - cm.XF_W


def write_capture(folder, results, ctls):
    """Both capture streams of each capture block. A capture job names lanes l and l + 1. The
    sweep before measures the two lanes after its own job, or lanes 0 and 1 without one, and
    every other lane is scaled by the widest word."""
    blocks = [b for b, ctl in enumerate(ctls) if ctl.get("capture", False)]
    assert len(blocks) <= CAP_BLOCKS
    info = [0xFF] * (3 * CAP_BLOCKS)
    data = [0] * (2 * CAP_BLOCKS * cm.SLOTS)
    for index, block in enumerate(blocks):
        before = ctls[block - 1]
        assert block >= 2 and before["echo_parts"] == 8 and not before.get("rate_2g5", False)
        first = before["capture_lane"] + 2 if before.get("capture", False) else 0
        measured = {lane % cm.LANES: signed_width(
            [v for slot in results[block - 2]["coef"][lane % cm.LANES] for v in slot])
            for lane in (first, first + 1)}
        info[3 * index] = block
        for stream in range(2):
            lane = ctls[block]["capture_lane"] + stream
            words, exp = capture_stream(results[block - 1]["coef"][lane],
                                        measured.get(lane, CAP_UNMEASURED))
            start = (2 * index + stream) * cm.SLOTS
            data[start:start + cm.SLOTS] = words
            info[3 * index + 1 + stream] = lane << 8 | (exp & 0x1F)
    write_hex(folder / "cap_info.hex", info, 4)
    write_hex(folder / "cap.hex", data, 8)


def update_scenario(rng):
    blocks = 32
    ctls = []
    for b in range(blocks):
        ctls.append({
            "echo_adapt": True,
            "next_adapt": b >= 9,
            "mu_echo": 0 if b in (6, 7) else 5,
            "mu_next": 7,
            "freeze": [b in (14, 15, 16) and p == 2 for p in range(4)],
            "echo_parts": 6 if b < 12 else 8,
            "capture": b in (20, 21),
            "capture_lane": {20: 10, 21: 12}.get(b, 0),
            "restart": b == 26,
        })
    events = {"missing_error": 12, "wrong_epoch_error": 18, "wrong_epoch_launch": 9,
              "wrong_part_launch": 15}
    results, launches = run_update("update", rng, blocks, ctls, events)

    # the scenario must keep exercising these cases
    merges = [b for b, r in enumerate(results) if r.get("merge")]
    saturated = any(abs(v) == (1 << 19) or v == (1 << 19) - 1
                    for r in results for lane in r["coef"] for slot in lane for v in slot)
    assert merges and saturated, (merges, saturated)
    assert any(r["launch"] is None for r in results[2:26])
    assert events["wrong_epoch_launch"] in launches and events["wrong_part_launch"] in launches


def reset_scenario(rng):
    blocks = 20
    ctls = [{"echo_adapt": True, "next_adapt": True, "mu_echo": 5, "mu_next": 7,
             "freeze": [False] * 4, "echo_parts": 8} for _ in range(blocks)]
    results, _ = run_update("reset", rng, blocks, ctls, {"reset": 9})
    assert any(r.get("merge") for r in results[:9]) and any(r.get("merge") for r in results[10:])


def rate_2g5_scenario(rng):
    """2.5G: blocks of 128 cycles and one NEXT partition per source. echo_parts of 6 and then
    3 makes three and then two echo partitions active."""
    blocks = 16
    ctls = [{"rate_2g5": True, "echo_adapt": True, "next_adapt": b >= 4,
             "mu_echo": 4, "mu_next": 5, "freeze": [False] * 4, "echo_parts": 6 if b < 8 else 3}
            for b in range(blocks)]
    results, _ = run_update("update_2g5", rng, blocks, ctls, {})
    assert any(r.get("merge") for r in results)


def restore_job(rng, group, large):
    """Random restore spectra for a group. Large ones put every word at 3 * 2^17 or more in
    magnitude, where the launch scale must stay at 0."""
    data, exps = [], []
    for _ in range(RES_STREAMS):
        if large:
            size = rng.integers(24577, 32768, size=(cm.SLOTS, 2))
            sign = rng.choice([-1, 1], size=(cm.SLOTS, 2))
            values = size * sign
            exps.append(3)
        else:
            values = rng.integers(-(1 << 15), 1 << 15, size=(cm.SLOTS, 2))
            exps.append(int(rng.integers(-4, 1)))
        data.append([(int(re), int(im)) for re, im in values])
    return {"group": group, "data": data, "exp": exps}


def restore_scenario(rng):
    """Restore jobs into adapting lanes. Only the echo partitions of pair 0 adapt, all in
    group 0, so every launch after a restore of that group is scaled by restored words.
    The streams of the job in block 22 carry the epoch of block 14, whose job is no longer
    one of the two kept, so the unit must drop them."""
    blocks = 24
    jobs = {6: (0, True), 7: (0, True), 11: (2, False), 14: (0, True), 18: (6, False),
            19: (0, False)}
    ctls = []
    for b in range(blocks):
        ctl = {"echo_adapt": True, "next_adapt": False, "mu_echo": 5, "mu_next": 7,
               "freeze": [p != 0 for p in range(cm.PAIRS)], "echo_parts": 8}
        if b in jobs:
            ctl["restore"] = restore_job(rng, *jobs[b])
        ctls.append(ctl)
    # own generator, so that the other blocks keep their data
    ctls[22]["restore"] = restore_job(np.random.default_rng(22), 0, False)
    ctls[22]["restore"]["epoch"] = 14
    results, launches = run_update("restore", rng, blocks, ctls, {})

    # launches right after a large restore of group 0, which the model scales by 0
    after = [b + 1 for b, (group, large) in jobs.items() if group == 0 and large]
    scaled = [launches[b]["shift"] for b in after if b in launches]
    assert scaled and all(shift == 0 for shift in scaled), scaled


def main():
    rng = np.random.default_rng(20261220)
    fbank_scenario(rng)
    update_scenario(rng)
    reset_scenario(rng)
    rate_2g5_scenario(rng)
    restore_scenario(rng)


if __name__ == "__main__":
    main()
