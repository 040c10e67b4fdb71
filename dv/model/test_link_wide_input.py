"""Whole receive chain with the equalizer input range widened to +-256 levels."""

import pytest

from link_checks import WIDE_INPUT, check_link, run_link


@pytest.mark.parametrize(
    "name,rate,main", [("ref100m", "5g", 10), ("ref100m", "2g5", 6), ("short10m", "5g", 6)]
)
def test_link_with_a_wider_equalizer_input(name, rate, main):
    check_link(run_link(name, rate, ffe_main=main, **WIDE_INPUT))
