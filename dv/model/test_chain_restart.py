"""Canceller restart of the receive chain on a second training."""

import numpy as np

import abt_model as model
import abt_plant as plant


def test_second_training_cancels_as_the_first():
    # The chain restarts its pipeline on entry to LISTEN and AGC, as the block
    # does after a fallback, so the second training must cancel as well as the first.
    channel = plant.Channel("short10m", "5g")
    training = [("AGC", 32), ("ECHO", 512), ("NEXT", 1024)]
    link = model.simulate_link(channel, training + [("LISTEN", 4)] + training, seed=5)
    chain, xtalk = link["chain"], link["xtalk"]
    next_blocks = chain.blocks_in(model.ST_NEXT)
    first, second = next_blocks[:1024], next_blocks[1024:]
    assert second[0] > first[-1] + 1
    before = chain.cancellation_db(xtalk, first[-16:])
    after = chain.cancellation_db(xtalk, second[-16:])
    print(f"after the first NEXT {np.round(before, 1)} dB, after the second {np.round(after, 1)} dB")
    assert np.all(before > 45.0)
    assert np.all(after > 45.0)
