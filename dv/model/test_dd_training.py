"""Equalizer training on its own PAM2 decisions, as the block trains."""

import numpy as np
import pytest

import abt_model as model
from link_checks import WIDE_INPUT, run_link, second_half

FAILED_SNR_DB = 24.5  # decisions that do not follow the partner give 24.1 dB


# the same settings as the passing runs with known training levels
@pytest.mark.parametrize("name,rate,main", [("ref100m", "5g", 10), ("ref100m", "2g5", 6), ("short10m", "5g", 6)])
def test_decision_directed_training_reaches_data(name, rate, main):
    link = run_link(name, rate, aided=False, ffe_main=main, **WIDE_INPUT)
    chain = link["chain"]
    snr = chain.snr_db(second_half(chain.blocks_in(model.ST_DATA)))
    print(f"{name} {rate}, trained on decisions: slicer SNR {np.round(snr, 2)} dB")
    assert np.all(snr > FAILED_SNR_DB)
