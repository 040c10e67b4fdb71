"""Bit-true TX FFT, filter bank sweep and output IFFT against direct convolution."""

import numpy as np
import pytest

import chain_cases

LSB_LIMIT = 2.0  # requirement: within 2 LSB of the equivalent time-domain taps, in ADC LSB


@pytest.mark.parametrize("name,rate", chain_cases.CASES)
def test_estimate_within_2_lsb_of_the_taps(name, rate):
    estimate, reference, lsb = chain_cases.run(name, rate)
    error = np.abs(estimate - reference)
    print(
        f"{name} {rate}: largest error {error.max():.3f} ADC LSB, "
        f"{error.max() / lsb:.1f} LSB of the estimate ({lsb:g} ADC LSB)"
    )
    assert error.max() <= LSB_LIMIT
