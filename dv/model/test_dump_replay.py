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
    meta.write_text(
        json.dumps(
            {
                "rate": link["rate"],
                "channel": link["name"],
                "precode_sample": link["first_sample"],
                "framing": "canceller",
                "aided": True,
            }
        )
    )
    report = model.run_dump(str(dump), str(meta))
    print(json.dumps(report))

    # the run is in the specified formats, and the double-precision column sits
    # within the requirement's 0.5 dB of it on the reference channel
    window = second_half(chain.blocks_in(model.ST_DATA))
    assert np.allclose(report["model_formats_snr_db"], chain.snr_db(window), atol=0.01)
    assert np.allclose(report["rtl_snr_db"], report["model_formats_snr_db"], atol=0.1)
    assert len(report["model_snr_db"]) == model.NUM_PAIRS
    assert np.allclose(report["model_snr_db"], report["model_formats_snr_db"], atol=0.5)
    assert np.allclose(report["cancellation_data_db"], chain.cancellation_db(link["xtalk"], chain.blocks_in(model.ST_DATA)[-16:]), atol=0.01)


def test_replay_of_port_samples(link, tmp_path):
    # The ADC code on a port line holds the echo of the DAC code on the same
    # line, as in the bench. The canceller then sees the echo three symbols
    # later than in the model's own run, which moves its tail by three taps.
    chain = link["chain"]
    total = len(chain.states) * model.BLOCK
    lag = model.TX_TO_DAC

    def later(values, count):
        return np.concatenate([np.zeros((4, count), dtype=values.dtype), values[:, : total - count]], axis=1)

    dump = tmp_path / "ports.txt"
    meta = tmp_path / "ports.json"
    model.write_dump(
        dump, link["states"][:total], later(link["adc"], lag), later(link["dac"], lag), cursor=later(link["cursor"], lag)
    )
    first = [s + lag for s in link["first_sample"]]
    exported = thp.coef_to_int(chain.exported).tolist()

    # the run's FFE on entry to DATA, as a capture whose boundary reaches the
    # equalizer in the first DATA block, with no freeze
    boundary = chain.blocks_in(model.ST_DATA)[0] + model.eq_lag_blocks(link["rate"])
    meta.write_text(
        json.dumps(
            {
                "rate": link["rate"],
                "channel": link["name"],
                "precode_sample": first,
                "framing": "ports",
                "aided": True,
                "dfe_export": exported,
                "capture": {
                    "block": boundary,
                    "done_block": boundary,
                    "agc_gain_code": np.round(chain.agc * 512).astype(int).tolist(),
                    "ffe": np.round(chain.ffe_data_entry * 2**14).astype(int).tolist(),
                },
            }
        )
    )
    report = model.run_dump(str(dump), str(meta))
    print(json.dumps(report))

    window = second_half(chain.blocks_in(model.ST_DATA))
    assert np.allclose(report["model_formats_snr_db"], chain.snr_db(window), atol=0.5)
    assert np.allclose(report["model_snr_db"], chain.snr_db(window), atol=0.5)
    data = chain.blocks_in(model.ST_DATA)[-16:]
    own = chain.cancellation_db(link["xtalk"], data)
    assert np.all(np.array(report["cancellation_data_db"]) > own - 3.0)
