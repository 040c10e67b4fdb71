"""Whole receive chain with the least-squares start of the FFE and DFE in EQ."""

import pytest

import abt_rxeq
from link_checks import check_link, run_link


@pytest.mark.parametrize("name,rate", [("ref100m", "5g"), ("ref100m", "2g5"), ("short10m", "5g")])
def test_decision_directed_link_with_the_start(name, rate):
    check_link(run_link(name, rate, aided=False, adaptation=abt_rxeq.LS_START))
