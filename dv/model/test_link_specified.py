"""Whole receive chain with the specified equalizer formats."""

import pytest

from link_checks import WIDE_INPUT, check_link, run_link


@pytest.mark.parametrize("name,rate", [("ref100m", "5g"), ("ref100m", "2g5"), ("short10m", "5g")])
def test_link_with_the_specified_formats(name, rate):
    check_link(run_link(name, rate))


def test_link_with_a_wider_input_and_the_specified_main_tap():
    # pair 1 is sampled where its precursor is strong, and its FFE converges
    # slowest
    check_link(run_link("ref100m", "5g", **WIDE_INPUT))
