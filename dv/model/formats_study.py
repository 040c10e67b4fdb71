#!/usr/bin/env python3
"""Slicer SNR of a link test's replay with the equalizer formats switched one at a time."""

import argparse
import copy
import dataclasses
import json
import pathlib

import numpy as np

import abt_model as model
import abt_plant
import abt_rxeq as rxeq


def prepare(folder, ffe_track=None):
    """The chain run to the block where it takes the captured state, and the rest of the inputs.

    ffe_track, where given, replaces the FFE's tracking step shift of the test's gears.
    """
    meta = json.loads((folder / "link_meta.json").read_text())
    if ffe_track is not None:
        gears = meta.setdefault("gears", {})
        gears["ffe"] = list(gears.get("ffe", model.DEFAULT_GEARS["ffe"]))[:4] + [ffe_track]
    dump = model.load_dump(folder / "link_dump.txt")
    chain = model.chain_from_meta(meta)
    adc, dac = model.port_framing(dump)
    total = adc.shape[1] // model.BLOCK * model.BLOCK
    first = [s + model.ADC_TO_RX for s in meta["precode_sample"]]
    inputs = {
        "adc": adc[:, :total],
        "dac": dac[:, :total],
        "states": dump["states"][:total],
        "data_mode": model.precode_mask(first, chain.main, total),
    }
    stop = chain.capture["eq_block"]
    for m in range(stop):
        s = slice(m * model.BLOCK, (m + 1) * model.BLOCK)
        chain.process_block(inputs["adc"][:, s], inputs["dac"][:, s], int(inputs["states"][s.start]), inputs["data_mode"][:, s])

    # echo and NEXT of the recorded DAC codes, moved into the canceller's framing
    channel = abt_plant.Channel(meta["channel"], meta.get("rate", "5g"))
    shift = model.ADC_TO_RX + model.TX_TO_DAC
    xtalk = channel.crosstalk(inputs["dac"].astype(float))
    inputs["xtalk"] = np.concatenate([np.zeros((4, shift)), xtalk[:, : total - shift]], axis=1)
    return meta, chain, stop, inputs


def replay(meta, chain, stop, inputs, formats, ideal=False):
    """Slicer SNR per pair over the testbench's window, from the capture on with the given formats.

    With ideal set the canceller's estimate is replaced by the plant's own echo and NEXT.
    """
    chain = copy.deepcopy(chain)
    eq = chain.eq
    eq.formats = formats
    eq.ffe_top = eq.ffe_limit - (2.0**-rxeq.FFE_ACC_FRAC if formats.taps else 0.0)
    eq.dfe_top = rxeq.DFE_LIMIT - (2.0**-rxeq.DFE_ACC_FRAC if formats.dfe else 0.0)
    blocks = inputs["adc"].shape[1] // model.BLOCK
    for m in range(stop, blocks):
        s = slice(m * model.BLOCK, (m + 1) * model.BLOCK)
        if ideal:
            estimate = chain.canceller.estimate
            chain.canceller.estimate = lambda dac, s=s, estimate=estimate: (estimate(dac), inputs["xtalk"][:, s])[1]
        chain.process_block(inputs["adc"][:, s], inputs["dac"][:, s], int(inputs["states"][s.start]), inputs["data_mode"][:, s])
    window, _ = model.snr_blocks(chain, meta, meta.get("framing", "ports") == "ports")
    return chain.snr_db(window)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="output folder of a link test, with link_dump.txt and link_meta.json")
    parser.add_argument("--ffe-track", type=int, help="FFE tracking step shift in place of the test's own")
    parser.add_argument("--without", action="append", default=[], metavar="SWITCH",
                        help="also replay with every switch on but this one")
    parser.add_argument("--no-single", action="store_true", help="leave out the runs with one switch on alone")
    args = parser.parse_args()
    meta, chain, stop, inputs = prepare(pathlib.Path(args.folder), args.ffe_track)
    print(f"FFE tracking step 2^-{meta['gears']['ffe'][4]}")
    names = [field.name for field in dataclasses.fields(rxeq.Formats)]
    unknown = set(args.without) - set(names)
    if unknown:
        parser.error(f"no switch {' '.join(sorted(unknown))}")
    runs = [("none", rxeq.EXACT, False)]
    if not args.no_single:
        runs += [(f"{name} alone", dataclasses.replace(rxeq.EXACT, **{name: True}), False) for name in names]
    runs += [(f"all but {name}", dataclasses.replace(rxeq.SPECIFIED_FORMATS, **{name: False}), False)
             for name in args.without]
    runs += [("all", rxeq.SPECIFIED_FORMATS, False), ("all, ideal canceller", rxeq.SPECIFIED_FORMATS, True)]
    print(f"{'formats':24s} slicer SNR of pairs 0 to 3 (dB)")
    for label, formats, ideal in runs:
        snr = replay(meta, chain, stop, inputs, formats, ideal)
        print(f"{label:24s} " + " ".join(f"{v:6.2f}" for v in snr), flush=True)


if __name__ == "__main__":
    main()
