"""Canceller training on the generated 100 m reference channel."""

import numpy as np
import pytest

import abt_model as model
import abt_plant as plant

TARGET_DB = 50.0  # combined echo and NEXT cancellation


@pytest.mark.parametrize("rate", ["5g", "2g5"])
def test_cancellation_on_reference_channel(rate):
    channel = plant.Channel("ref100m", rate)
    schedule = model.SCHEDULE[:2]
    link = model.simulate_link(channel, schedule, seed=7)
    chain, xtalk = link["chain"], link["xtalk"]

    echo_end = chain.cancellation_db(xtalk, chain.blocks_in(model.ST_ECHO)[-16:])
    final = chain.cancellation_db(xtalk, chain.blocks_in(model.ST_NEXT)[-16:])
    print(f"ref100m {rate}: after ECHO {np.round(echo_end, 1)} dB, after NEXT {np.round(final, 1)} dB")
    assert np.all(final >= TARGET_DB)


def test_echo_alone_is_limited_by_next():
    # with NEXT still uncancelled the echo-only phase cannot pass the NEXT level
    channel = plant.Channel("ref100m", "5g")
    link = model.simulate_link(channel, [("ECHO", 256)], seed=8)
    chain, xtalk = link["chain"], link["xtalk"]
    echo_end = chain.cancellation_db(xtalk, range(240, 256))
    echo = 10 ** (np.array(channel.meta["echo_db"]) / 10)
    crosstalk = np.sum(10 ** (np.array(channel.meta["next_db"]) / 10), axis=1)
    bound = 10 * np.log10(1 + echo / crosstalk)
    print(f"after ECHO {np.round(echo_end, 1)} dB, bound with NEXT left {np.round(bound, 1)} dB")
    assert np.all(echo_end > bound - 3.0)
    assert np.all(echo_end < bound + 0.5)
