"""Cancellation that the bit-true estimate path allows on the reference channel."""

import numpy as np
import pytest

import chain_cases

TARGET_DB = 50.0  # combined echo and NEXT cancellation


@pytest.mark.parametrize("rate", ["5g", "2g5"])
def test_estimate_resolution_allows_50_db(rate):
    estimate, reference, lsb = chain_cases.run("ref100m", rate)
    error = estimate - reference
    ceiling = 10 * np.log10(np.sum(reference**2, axis=1) / np.sum(error**2, axis=1))
    print(
        f"ref100m {rate}: estimate LSB {lsb:g} ADC LSB, error rms {np.sqrt(np.mean(error**2)):.2f} ADC LSB, "
        f"largest {np.max(np.abs(error)):.2f}, ceiling per pair {np.round(ceiling, 1)} dB"
    )
    assert np.all(ceiling >= TARGET_DB)
