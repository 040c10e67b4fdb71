"""Equalizer training on its own PAM2 decisions, as the block trains."""

import pytest

from link_checks import check_link, run_link


@pytest.mark.parametrize("name,rate", [("ref100m", "5g"), ("ref100m", "2g5"), ("short10m", "5g")])
def test_decision_directed_training_reaches_data(name, rate):
    check_link(run_link(name, rate, aided=False))
