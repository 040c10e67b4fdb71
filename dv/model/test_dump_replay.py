"""Replay of a link run through the dump interface."""

import json

import numpy as np
import pytest

import abt_model as model
import abt_thp as thp
from link_checks import run_link, second_half


@pytest.fixture(scope="module")
def link():
    return run_link("ref100m", "2g5")


def test_dump_replay_reproduces_the_run(link, tmp_path):
    chain = link["chain"]
    total = len(chain.states) * model.BLOCK

    # the run's own outputs stand in for the block's soft values and codes
    soft = thp.receive_modulo(thp.to_soft(np.concatenate(chain.soft, axis=1)))
    code = thp.slice_pam16(soft)
    dump = tmp_path / "dump.txt"
    meta = tmp_path / "dump.json"
    model.write_dump(
        dump, link["states"][:total], link["adc"][:, :total], link["dac"][:, :total], soft, code, link["cursor"][:, :total]
    )
    meta.write_text(json.dumps({"rate": link["rate"], "channel": link["name"], "precode_sample": link["first_sample"]}))
    report = model.run_dump(str(dump), str(meta))
    print(json.dumps(report))

    window = second_half(chain.blocks_in(model.ST_DATA))
    assert np.allclose(report["model_snr_db"], chain.snr_db(window), atol=0.01)
    assert np.allclose(report["rtl_snr_db"], report["model_snr_db"], atol=0.1)
    assert np.allclose(report["cancellation_data_db"], chain.cancellation_db(link["xtalk"], chain.blocks_in(model.ST_DATA)[-16:]), atol=0.01)
