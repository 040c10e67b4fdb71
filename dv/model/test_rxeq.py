"""Equalizer formats, LMS timing and the loop controls per state."""

import dataclasses

import numpy as np
import pytest

import abt_model as model
import abt_rxeq as rxeq

NO_DATA = np.zeros((4, 64), dtype=bool)


def test_quarter_level_input_gives_whole_levels():
    rng = np.random.default_rng(61)
    levels = rng.choice([-9.0, 9.0], size=(4, 64))
    eq = rxeq.Equalizer()
    soft, dec, err = eq.block(levels / 4, NO_DATA)

    # y(n) decides the symbol whose main sample is x(n - main)
    main = rxeq.FFE_MAIN
    assert np.array_equal(dec[:, main:], levels[:, :-main])
    assert np.allclose(err[:, main:], 0.0)


def test_ffe_update_lands_ten_symbols_later():
    eq = rxeq.Equalizer()
    eq.adapt_ffe = True
    eq.mu_ffe = 2.0**-11
    samples = np.zeros((4, 64))
    samples[:, 0] = 0.25

    # symbol 0 sees y = 0, decides +9 and clips its error to -2
    eq.block(samples[:, :10], NO_DATA[:, :10])
    assert eq.ffe[0, 0] == 0.0
    eq.block(samples[:, 10:11], NO_DATA[:, :1])
    assert eq.ffe[0, 0] == pytest.approx(2.0 * 2.0**-11 * 0.25)


@pytest.mark.parametrize("shift", [11, 12, 13, 15])
def test_ffe_step_follows_the_integer_datapath(shift):
    rng = np.random.default_rng(shift)
    err_codes = rng.integers(-(1 << 15), 1 << 15, size=4)  # slicer error, s4.11
    err_codes[:2] = [4095, -4097]  # just beyond the LMS clip
    sample_codes = rng.integers(-(1 << 14), 1 << 14, size=(4, 16))  # delay line, s5.9
    eq = rxeq.Equalizer()
    step = eq._ffe_step(np.full(4, 2.0**-shift), err_codes / 2.0**11, sample_codes / 2.0**9)

    # error to s1.10 and sample to s5.7 by truncation, the product moved onto the s1.26
    # accumulator and shifted right by the step, then subtracted from the tap
    for pair in range(4):
        err = min(max(int(err_codes[pair]) >> 1, -2048), 2047)
        for lane in range(16):
            product = err * (int(sample_codes[pair, lane]) >> 2)
            expected = -((product << 9) >> shift)
            assert step[pair, lane] * 2.0**rxeq.FFE_ACC_FRAC == expected


def test_ffe_output_follows_the_pair_sums_of_the_datapath():
    rng = np.random.default_rng(14)
    trials = 16
    moved = 0
    for _ in range(trials):
        sample_codes = rng.integers(-(1 << 8), 1 << 8, size=(4, rxeq.FFE_TAPS))  # delay line, s5.9
        tap_codes = rng.integers(-(1 << 9), 1 << 9, size=(4, rxeq.FFE_TAPS))  # filter taps, s1.12
        samples = sample_codes[:, ::-1] / 2.0**9  # oldest first, x(n) last
        outputs = {}
        for sums in (True, False):
            formats = dataclasses.replace(rxeq.SPECIFIED_FORMATS, sums=sums)
            eq = rxeq.Equalizer(dataclasses.replace(rxeq.SPECIFIED, formats=formats))
            eq.ffe[:] = tap_codes / 2.0**12
            eq.history = samples[:, :-1].copy()
            _, dec, err = eq.block(samples[:, -1:], NO_DATA[:, :1])
            outputs[sums] = (dec + err)[:, 0]  # y, with no DFE in training

        # products of s5.9 and s1.12 in 2^-21, each pair of taps 2i and 2i + 1 truncated to
        # 2^-14, then y = 4 S 2^-14 rounded half up to s7.11
        for pair in range(4):
            products = [int(sample_codes[pair, k]) * int(tap_codes[pair, k]) for k in range(rxeq.FFE_TAPS)]
            total = sum((products[2 * i] + products[2 * i + 1]) >> 7 for i in range(rxeq.FFE_TAPS // 2))
            assert outputs[True][pair] * 2.0**11 == (total + 1) >> 1
            exact = (4 * sum(products) + (1 << 9)) >> 10
            assert outputs[False][pair] * 2.0**11 == exact
            moved += outputs[True][pair] != outputs[False][pair]
    assert moved > 0


def test_dfe_update_lands_six_symbols_later():
    eq = rxeq.Equalizer()
    eq.adapt_dfe = True
    eq.mu_dfe = 2.0**-11
    samples = np.full((4, 64), 2.0)
    eq.history[:] = 2.0
    eq.block(samples[:, :6], NO_DATA[:, :6])

    # symbols 0 to 5 had no past decisions, so the first step is the one of
    # symbol 8 (phase 0 again, y = 8, decision +9), which lands before symbol 14
    eq.block(samples[:, 6:14], NO_DATA[:, :8])
    assert np.all(eq.dfe == 0.0)
    eq.block(samples[:, 14:15], NO_DATA[:, :1])
    assert np.allclose(eq.dfe[:, :3], -(2.0**-11))
    assert np.all(eq.dfe[:, 3:] == 0.0)


def test_pinned_main_tap_holds():
    rng = np.random.default_rng(62)
    eq = rxeq.Equalizer()
    eq.adapt_ffe = True
    eq.mu_ffe = 2.0**-8
    eq.pinned[0] = True
    eq.block(rng.normal(0, 2, (4, 640)), np.zeros((4, 640), dtype=bool))
    assert eq.ffe[0, rxeq.FFE_MAIN] == 1.0
    assert np.all(eq.ffe[1:, rxeq.FFE_MAIN] != 1.0)
    assert np.any(eq.ffe[0] != np.eye(rxeq.FFE_TAPS)[rxeq.FFE_MAIN])


@pytest.mark.parametrize("role, polarity, main", [
    ("slave", [1, 0, 0, 0], -1.0),
    ("slave", [0, 0, 0, 0], 1.0),
    ("master", [1, 0, 0, 0], 1.0),
])
def test_pinned_main_tap_takes_the_receive_polarity(role, polarity, main):
    chain = model.ReceiveChain("5g", role=role, rx_polarity=polarity)
    chain._controls(model.ST_IDLE)
    chain.state_prev = model.ST_IDLE
    assert np.all(chain.eq.ffe[:, rxeq.FFE_MAIN] == 1.0)

    # the pin is on at the restart of LISTEN (AGC for a master)
    first = model.ST_LISTEN if role == "slave" else model.ST_AGC
    chain._controls(first)
    chain.state_prev = first
    assert chain.eq.ffe[0, rxeq.FFE_MAIN] == main
    assert np.all(chain.eq.ffe[1:, rxeq.FFE_MAIN] == 1.0)

    # LMS leaves the pin, and a restart of the pair in EQ returns to it
    rng = np.random.default_rng(63)
    chain.eq.adapt_ffe = True
    chain.eq.mu_ffe = 2.0**-8
    chain.eq.block(rng.normal(0, 2, (4, 640)), np.zeros((4, 640), dtype=bool))
    if role == "slave":
        assert chain.eq.ffe[0, rxeq.FFE_MAIN] == main
    chain.eq.ffe[0] = 0.5
    chain.eq._restart_pair(0)
    assert chain.eq.ffe[0, rxeq.FFE_MAIN] == main


def test_pinned_solve_takes_the_sign_of_the_pin():
    lags = rxeq.identify_lags(rxeq.Start())
    g = np.where(lags == 0, 2.0, 0.0) + np.where(lags == 1, 0.8, 0.0) + np.where(lags == -1, 0.3, 0.0)
    ffe, dfe = rxeq.solve_start(g, 0.05, lags, 48, rxeq.pinned_main(rxeq.POLARITY_NORMAL))
    ffe_neg, dfe_neg = rxeq.solve_start(-g, 0.05, lags, 48, rxeq.pinned_main(rxeq.POLARITY_INVERTED))
    assert ffe[rxeq.FFE_MAIN] == 1.0 and ffe_neg[rxeq.FFE_MAIN] == -1.0
    assert np.allclose(ffe_neg, -ffe)
    assert np.allclose(dfe_neg, dfe)


# control word of the sequencer note, per state: (dc, agc in its first blocks,
# ffe, dfe, echo, next)
SLAVE_CONTROLS = {
    model.ST_LISTEN: (True, True, True, True, False, False),
    model.ST_AGC: (True, False, False, False, False, False),
    model.ST_ECHO: (False, False, False, False, True, False),
    model.ST_NEXT: (False, False, False, False, True, True),
    model.ST_TIMING: (False, True, True, True, False, False),
    model.ST_EQ: (False, False, True, True, False, False),
    model.ST_EXCHANGE: (False, False, True, False, False, False),
    model.ST_DATA: (True, False, True, False, True, True),
}


@pytest.mark.parametrize("role", ["master", "slave"])
def test_loop_controls_follow_the_sequencer(role):
    chain = model.ReceiveChain("5g", role=role)
    for state, expected in SLAVE_CONTROLS.items():
        chain._controls(state)
        chain.state_prev = state
        seen = (
            chain.dc_adapt,
            chain.agc_adapt,
            chain.eq.adapt_ffe,
            chain.eq.adapt_dfe,
            chain.canceller.adapt_echo,
            chain.canceller.adapt_next,
        )
        if role == "master" and state == model.ST_LISTEN:
            expected = (False,) * 6
        assert seen == expected, state
        assert chain.eq.pinned[0] == (role == "slave")

    # the AGC stops after agc_blocks blocks of TIMING
    chain._controls(model.ST_TIMING)
    chain.state_prev = model.ST_TIMING
    chain.state_blocks = model.AGC_BLOCKS
    chain._controls(model.ST_TIMING)
    assert not chain.agc_adapt


def test_restart_and_export():
    chain = model.ReceiveChain("5g")
    chain.eq.ffe[:] = 0.5
    chain.eq.dfe[:] = 0.25
    chain._controls(model.ST_EQ)
    chain.state_prev = model.ST_EQ
    chain._controls(model.ST_EXCHANGE)
    assert np.all(chain.exported == 0.25)
    chain.state_prev = model.ST_EXCHANGE
    chain._controls(model.ST_AGC)
    assert np.array_equal(chain.eq.ffe, np.tile(np.eye(rxeq.FFE_TAPS)[rxeq.FFE_MAIN], (4, 1)))
    assert np.all(chain.eq.dfe == 0.0)


def test_canceller_steps_in_register_terms():
    chain = model.ReceiveChain("5g")
    chain._controls(model.ST_ECHO)
    assert chain.canceller.mu_echo == 2.0**-2
    chain.state_prev = model.ST_ECHO
    chain._controls(model.ST_NEXT)
    assert chain.canceller.mu_echo == 2.0**-3
    assert chain.canceller.mu_next == 2.0**-2
    chain.state_prev = model.ST_NEXT
    chain._controls(model.ST_DATA)
    assert chain.canceller.mu_echo == 2.0**-14
    assert chain.canceller.delay == 5
    assert model.ReceiveChain("2g5").canceller.delay == 4


@pytest.mark.parametrize("agc_blocks, average", [(64, 32), (40, 16), (5, 2), (1, 0)])
def test_agc_holds_its_mean_over_the_window_end(agc_blocks, average):
    rng = np.random.default_rng(agc_blocks)
    chain = model.ReceiveChain("5g", agc_blocks=agc_blocks)
    dac = np.zeros((4, 64), dtype=np.int64)
    for _ in range(agc_blocks + 2):
        adc = rng.integers(-300, 301, size=(4, 64))
        chain.process_block(adc, dac, model.ST_TIMING, NO_DATA)

    # the AGC rule of the converter note, run again on the logged cancelled signal
    gain = np.ones(4)
    gains = []
    shift0, blocks0, shift1, _, _ = chain.gears["agc"]
    for block in range(agc_blocks):
        mu = 2.0 ** -(shift0 if block < blocks0 else shift1)
        for j in range(64):
            x = chain._agc_output(chain.r[block][:, j], gain)
            gain = np.clip(gain + mu * (chain.agc_target - np.abs(x)), 0.0, model.AGC_MAX)
            gains.append(gain.copy())
    expected = np.mean(gains[len(gains) - 64 * average :], axis=0) if average else gain
    assert np.allclose(chain.agc, expected)
    assert np.allclose(chain.agc_log[-1], expected)
