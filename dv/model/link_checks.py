"""Shared checks of the whole-chain link tests."""

import math

import numpy as np

import abt_model as model
import abt_plant as plant
import abt_thp as thp

SCHEDULE = model.DEFAULT_SCHEDULE

# equalizer input range of +-256 levels instead of the specified +-128
WIDE_INPUT = {"eq_limit": 64.0}


def partner_errors(chain, channel, partner_codes, blocks):
    """Data-mode decisions that differ from the partner's codes, per pair."""
    errors = np.zeros(4, dtype=int)
    checked = np.zeros(4, dtype=int)
    for m in blocks:
        index = m * model.BLOCK + np.arange(model.BLOCK)
        for p in range(4):
            mode = chain.data[m][p]
            sent = index - chain.main - channel.delay[p] - model.THROUGH_CURSOR
            decided = thp.code_of_level(chain.dec[m][p][mode])
            errors[p] += np.count_nonzero(decided != partner_codes[p, sent[mode]])
            checked[p] += np.count_nonzero(mode)
    return errors, checked


def expected_errors(snr_db, count):
    """PAM16 symbol errors for Gaussian noise at that slicer SNR."""
    sigma = math.sqrt(85.0 / 10 ** (snr_db / 10))
    return count * 2 * (15 / 16) * 0.5 * math.erfc(1 / (sigma * math.sqrt(2)))


def second_half(blocks):
    return blocks[len(blocks) // 2 :]


def check_link(link):
    chain, channel = link["chain"], link["channel"]
    mse_db = np.round(10 * np.log10(np.maximum(chain.eq.mse, 1e-12)), 1)
    lt_db = np.round(10 * np.log10(np.maximum(chain.eq.mse_lt, 1e-12)), 1)
    print(f"{link['name']} {link['rate']} (FFE main tap {chain.main}): EQ {link['eq_blocks']} blocks, "
          f"MSE {mse_db} dB, long-term {lt_db} dB")
    assert not link["eq_timeout"], f"EQ not left within {link['eq_blocks']} blocks, MSE {mse_db} dB, long-term {lt_db} dB"
    data = chain.blocks_in(model.ST_DATA)
    errors, checked = partner_errors(chain, channel, link["partner_codes"], second_half(data))
    snr = chain.snr_db(second_half(data))
    cancel = chain.cancellation_db(link["xtalk"], data[-16:])
    print(
        f"{link['name']} {link['rate']} (FFE main tap {chain.main}): slicer SNR {np.round(snr, 2)} dB, "
        f"cancellation {np.round(cancel, 1)} dB, symbol errors {errors.tolist()} of {checked.tolist()}"
    )
    assert np.all(checked > 5000)

    # 24.1 dB is the SNR of decisions that no longer follow the partner
    assert np.all(snr > 25.0)
    for p in range(4):
        allowed = 3 * expected_errors(snr[p], checked[p]) + 3
        assert errors[p] <= allowed, f"pair {p}: {errors[p]} errors, {allowed:.1f} allowed at {snr[p]:.2f} dB"
    if link["name"] == "ref100m":
        assert np.all(cancel >= 50.0)


def run_link(name, rate, aided=True, schedule=None, **options):
    channel = plant.Channel(name, rate)
    schedule = SCHEDULE[rate] if schedule is None else schedule
    result = model.simulate_link(channel, schedule, seed=3, aided=aided, **options)
    result.update(name=name, rate=rate, channel=channel)
    return result
