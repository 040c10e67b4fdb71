"""Restart and polarity check of pairs that do not follow the partner, in EQ."""

import json

import numpy as np
import pytest

import abt_model as model
import abt_rxeq as rxeq

WINDOW = rxeq.LOCK_WINDOW
CURSORS = np.array([0.08, 0.85, 0.25, -0.08])
NO_DATA = np.zeros((4, 64), dtype=bool)
UNIT = np.eye(rxeq.FFE_TAPS)[rxeq.FFE_MAIN]


def partner_input(seed, symbols, dead=(), inverted=()):
    """FFE input of every pair: the partner's PAM2 through a short channel, a quarter of the level.

    A dead pair sees nothing. An inverted pair sees its line negated.
    """
    rng = np.random.default_rng(seed)
    signs = rng.choice([-1.0, 1.0], size=(4, symbols))
    x = np.zeros((4, symbols))
    for p in range(4):
        x[p] = np.convolve(signs[p], CURSORS)[:symbols] * rxeq.TRAIN_LEVEL / 4
        x[p] += rng.normal(0.0, 0.02, symbols)
    for p in dead:
        x[p] = 0.0
    for p in inverted:
        x[p] = -x[p]
    return np.floor(x * 2048) / 2048


def equalizer(adaptation=rxeq.LMS_ONLY):
    eq = rxeq.Equalizer(adaptation)
    eq.adapt_ffe = eq.adapt_dfe = True
    eq.mu_ffe = eq.mu_dfe = 2.0**-11
    return eq


def run(eq, x, first=0, last=None):
    """Symbols first to last of x, a block at a time."""
    last = x.shape[1] if last is None else last
    for start in range(first, last, 64):
        eq.block(x[:, start : start + 64], NO_DATA)


def enter_eq(eq):
    eq.lock_enable = True
    eq.lock_reset()


def test_trained_pairs_are_left_alone():
    eq = equalizer()
    x = partner_input(1, 3 * WINDOW)
    enter_eq(eq)
    run(eq, x)

    assert eq.lock_events == []
    assert len(eq.lock_means) == 3
    # the window mean is close to 9 levels on a pair that follows the partner
    assert np.all(eq.lock_means[-1] > 8.0)
    assert np.all(eq.mse < rxeq.LOCK_MSE_MAX)


def test_a_pair_that_repeats_its_own_decisions_is_restarted():
    eq = equalizer()
    live = partner_input(2, 2 * WINDOW)
    run(eq, live, 0, WINDOW)

    # the line of pair 2 goes dead in EQ, and its DFE learns to reproduce its own decisions
    enter_eq(eq)
    dead = partner_input(2, 2 * WINDOW, dead=(2,))
    run(eq, dead, 0, WINDOW - 64)
    assert eq.mse[2] < rxeq.LOCK_MSE_MAX
    assert np.any(eq.dfe[2] != 0.0)
    others = eq.ffe.copy(), eq.dfe.copy()
    eq.block(dead[:, WINDOW - 64 : WINDOW], NO_DATA)

    assert [(s, p, kind) for s, p, kind, _ in eq.lock_events] == [(WINDOW, 2, "restart")]
    assert eq.lock_events[0][3] < rxeq.LOCK_CORR_MIN
    assert np.array_equal(eq.ffe[2], UNIT)
    assert np.all(eq.dfe[2] == 0.0)
    assert np.all(eq.ffe_pending[:, 2] == 0.0) and np.all(eq.dfe_pending[:, 2] == 0.0)
    # the other pairs go on with their own taps, within the LMS steps of the last block
    for p in (0, 1, 3):
        assert not np.array_equal(eq.ffe[p], UNIT)
        assert np.max(np.abs(eq.ffe[p] - others[0][p])) < 1e-3
        assert np.max(np.abs(eq.dfe[p] - others[1][p])) < 1e-3


def test_the_detector_waits_for_a_low_mse():
    # a dead pair whose DFE does not adapt keeps an MSE of one squared level, so no window acts
    eq = equalizer()
    eq.adapt_dfe = False
    enter_eq(eq)
    run(eq, partner_input(3, 2 * WINDOW, dead=(2,)))

    assert eq.lock_events == []
    assert eq.lock_means[-1][2] < rxeq.LOCK_CORR_MIN
    assert eq.mse[2] >= rxeq.LOCK_MSE_MAX


def inverted_equalizer(seed, pairs):
    """Pairs whose line and FFE are both negated: every decision is the partner's symbol inverted."""
    eq = equalizer()
    eq.ffe[list(pairs)] *= -1.0
    return eq, partner_input(seed, 3 * WINDOW, inverted=pairs)


def test_an_inverted_pair_is_turned():
    eq, x = inverted_equalizer(4, (1,))
    run(eq, x, 0, WINDOW)
    enter_eq(eq)
    run(eq, x, WINDOW, 2 * WINDOW - 64)
    assert eq.ffe[1, rxeq.FFE_MAIN] < 0.0
    before_ffe, before_dfe = eq.ffe[1].copy(), eq.dfe[1].copy()
    eq.block(x[:, 2 * WINDOW - 64 : 2 * WINDOW], NO_DATA)

    assert [(s, p, kind) for s, p, kind, _ in eq.lock_events] == [(WINDOW, 1, "turn")]
    # y a does not see the inversion, since the decisions are made from y
    assert eq.lock_events[0][3] > rxeq.LOCK_CORR_MIN
    assert eq.ffe[1, rxeq.FFE_MAIN] > 0.0
    # taps of the last symbols of the window are negated in the port format; the DFE stays
    port = rxeq.floor_to(eq.ffe[1], rxeq.FFE_PORT_FRAC)
    assert np.array_equal(eq.ffe[1], port)
    assert np.max(np.abs(eq.ffe[1] + before_ffe)) < 2e-3
    assert np.max(np.abs(eq.dfe[1] - before_dfe)) < 2e-3

    # the next window decides the partner's symbols the right way up, and nothing acts again
    run(eq, x, 2 * WINDOW)
    assert len(eq.lock_events) == 1
    assert eq.lock_means[-1][1] > 8.0


def test_a_turn_saturates_at_the_top_code():
    eq = equalizer()
    eq.ffe[0, rxeq.FFE_MAIN] = -2.0
    eq._turn_pair(0)
    assert eq.ffe[0, rxeq.FFE_MAIN] == 2.0 - 2.0**-rxeq.FFE_PORT_FRAC


def test_the_expected_sign_follows_the_receive_polarity():
    # pair 1 is inverted on purpose (expected sign negative), pair 3 normal against an
    # inverted expectation
    eq, x = inverted_equalizer(5, (1,))
    eq.expected_sign = np.array([1, -1, 1, -1])
    run(eq, x, 0, WINDOW)
    enter_eq(eq)
    run(eq, x, WINDOW, 2 * WINDOW)

    assert [(s, p, kind) for s, p, kind, _ in eq.lock_events] == [(WINDOW, 3, "turn")]
    assert eq.ffe[1, rxeq.FFE_MAIN] < 0.0
    assert eq.ffe[3, rxeq.FFE_MAIN] < 0.0


def test_a_pinned_pair_is_never_turned():
    eq, x = inverted_equalizer(6, (0,))
    eq.pinned[0] = True
    run(eq, x, 0, WINDOW)
    enter_eq(eq)
    run(eq, x, WINDOW, 2 * WINDOW)
    assert eq.lock_events == []


def test_a_restart_wins_over_a_turn():
    eq = equalizer()
    eq.ffe[2] = -UNIT
    enter_eq(eq)
    run(eq, partner_input(7, WINDOW, dead=(2,)))
    assert [(s, p, kind) for s, p, kind, _ in eq.lock_events] == [(WINDOW, 2, "restart")]
    assert np.array_equal(eq.ffe[2], UNIT)


# POLARITY MARGIN
# One window of decisions that follow the partner at a low MSE, behind an FFE of pair 2 that holds
# a tap of each sign. Only a lead of more than a quarter for the unexpected sign turns the pair.
def window_behind(taps, expected_sign):
    eq = equalizer()
    eq.expected_sign[2] = expected_sign
    eq.ffe[2] = 0.0
    for index, value in taps.items():
        eq.ffe[2, index] = value
    enter_eq(eq)
    eq.mse = np.full(4, rxeq.LOCK_MSE_MAX / 4)
    decisions = np.random.default_rng(18).choice([-1.0, 1.0], size=(WINDOW, 4))
    for decision in decisions:
        eq._lock_step(9.0 * decision, decision)
    return [(p, kind) for _, p, kind, _ in eq.lock_events]


@pytest.mark.parametrize(
    "main, other, turned",
    [
        (0.75, -0.735, False),  # 0.98
        (0.75, -0.75, False),
        (0.75, -0.825, False),  # 1.10
        (0.75, -0.9375, False),  # exactly 1.25
        (0.75, -0.9375 - 2.0**-14, True),
        (0.75, -1.0125, True),  # 1.35
        (0.0, -0.75, True),
    ],
)
@pytest.mark.parametrize("expected_sign", [1, -1])
def test_a_turn_needs_a_lead_of_a_quarter(main, other, turned, expected_sign):
    taps = {rxeq.FFE_MAIN: main * expected_sign, rxeq.FFE_MAIN + 3: other * expected_sign}
    assert window_behind(taps, expected_sign) == ([(2, "turn")] if turned else [])


# START OWED AGAIN
# A small schedule, so that windows and solves pass quickly: one solver of 600 symbols, reads
# of 100 and a history of 20 symbols per pair.
SMALL = rxeq.Start(window=256, post_lags=24, iterations=8, solve_cycles=600, read_cycles=100, prime=20)


def push(unit, symbols, rng):
    loads = []
    for _ in range(symbols):
        s = rng.choice([-1.0, 1.0], size=4)
        for pair, _, _ in unit.push(2.25 * s, s):
            loads.append((unit.symbol, pair))
    return loads


def test_the_schedule_without_a_restart():
    unit = rxeq.StartUnit(SMALL)
    loads = push(unit, 6000, np.random.default_rng(8))
    assert [pair for _, pair in loads] == [0, 1, 2, 3, 0, 1, 2, 3]
    assert unit.done and np.all(unit.final)


def test_a_restart_drops_the_open_window_and_voids_the_solve():
    unit = rxeq.StartUnit(SMALL)
    rng = np.random.default_rng(9)
    # pair 0's window closed at 276 and its solve runs to 876, pair 1's window is open
    loads = push(unit, 400, rng)
    assert loads == [] and unit.selected == 1 and unit.count > 0
    unit.restart(0)
    unit.restart(1)
    assert unit.pending == [] and unit.count == 0
    assert [void for _, _, void in unit.restarts] == [True, False]
    assert unit.open_at == 400 + SMALL.prime
    assert list(unit.owed) == [2, 2, 2, 2]
    loads += push(unit, 12000, rng)

    # pair 0's void solve gave no load, and every pair got both of its passes, in turn
    # from the pair whose window was dropped
    assert [pair for _, pair in loads] == [1, 2, 3, 0, 1, 2, 3, 0]
    assert unit.done and np.all(unit.final)
    # the solver still ran pair 0's void solve to its end, so the next one started after it
    assert loads[0][0] == 876 + SMALL.solve_cycles


def test_a_restart_after_the_last_load_owes_both_passes_again():
    unit = rxeq.StartUnit(SMALL)
    rng = np.random.default_rng(10)
    push(unit, 6000, rng)
    assert unit.done
    unit.restart(2)
    assert not unit.done and not unit.final[2] and np.all(unit.final[[0, 1, 3]])
    loads = push(unit, 3000, rng)

    assert [pair for _, pair in loads] == [2, 2]
    # history, window and two solves, the second window opening after the solver's read
    assert loads[-1][0] == 6000 + SMALL.prime + SMALL.window + 2 * SMALL.solve_cycles
    assert unit.done


def test_a_restart_in_the_equalizer_owes_the_start_again():
    eq = equalizer(rxeq.Adaptation(start=SMALL))
    eq.start_enable = True
    enter_eq(eq)
    eq.start_unit.reset()
    x = partner_input(11, 2 * WINDOW, dead=(3,))
    run(eq, x, 0, WINDOW)

    assert [(s, p, kind) for s, p, kind, _ in eq.lock_events] == [(WINDOW, 3, "restart")]
    assert eq.start_unit.restarts == [(WINDOW, 3, False)]
    assert eq.start_unit.owed[3] == SMALL.passes and not eq.start_unit.final[3]
    assert not eq.start_done


# LINK REPLAY
# A recorded EQ of four pairs through the dump interface, at a gain of 1.0 and with the
# canceller idle, so that the ADC code is 64 times the FFE input.
def replay(tmp_path, x, **meta):
    blocks = x.shape[1] // 64
    states = np.full(blocks * 64, model.ST_EQ)
    adc = np.round(x[:, : blocks * 64] * model.AGC_UNIT).astype(np.int64)
    dac = np.zeros_like(adc)
    dump = tmp_path / "dump.txt"
    model.write_dump(dump, states, adc, dac)
    side = {"rate": "5g", "framing": "canceller", "precode_sample": [10**9] * 4, "agc_gain_code": [512] * 4}
    side.update(meta)
    chain, _, _, _, _ = model.replay_dump(model.load_dump(dump), side, rxeq.SPECIFIED_FORMATS)
    return chain


def test_the_replay_restarts_a_dead_pair(tmp_path):
    chain = replay(tmp_path, partner_input(12, WINDOW + 128, dead=(0,)))
    events = [(s, p, kind) for s, p, kind, _ in chain.eq.lock_events]
    assert events == [(WINDOW, 0, "restart")]
    assert chain.eq.start_unit.restarts == [(WINDOW, 0, False)]


@pytest.mark.parametrize("polarity, turned", [([0, 0, 0, 0], []), ([0, 1, 0, 0], [1])])
def test_the_replay_takes_the_receive_polarity(tmp_path, polarity, turned):
    chain = replay(tmp_path, partner_input(13, WINDOW + 128), rx_polarity=polarity)
    assert [p for _, p, kind, _ in chain.eq.lock_events if kind == "turn"] == turned
    assert all(kind == "turn" for _, _, kind, _ in chain.eq.lock_events)


def test_the_detector_runs_in_eq_only():
    chain = model.ReceiveChain("5g")
    for state in (model.ST_TIMING, model.ST_EXCHANGE, model.ST_DATA):
        chain._controls(state)
        chain.state_prev = state
        assert not chain.eq.lock_enable
    chain._controls(model.ST_EQ)
    assert chain.eq.lock_enable


def test_an_untrained_pair_is_restarted_after_four_windows():
    # pair 1 sees loud noise alone, so its error reaches a level on most symbols
    eq = equalizer()
    x = partner_input(6, 9 * WINDOW)
    x[1] = np.floor(np.random.default_rng(16).normal(0.0, 2.0, x.shape[1]) * 2048) / 2048
    enter_eq(eq)
    run(eq, x)

    restarts = [(symbol, pair) for symbol, pair, action, _ in eq.lock_events if action == "restart"]
    assert restarts == [(4 * WINDOW, 1), (8 * WINDOW, 1)]
    # the window mean is beyond the own-decision level, so only the MSE can show the pair
    assert all(means[1] >= rxeq.LOCK_CORR_MIN for means in eq.lock_means)
    assert eq.mse[1] >= rxeq.UNTRAINED_MSE_MIN
    assert all(action != "turn" for _, _, action, _ in eq.lock_events)


def test_a_slave_keeps_only_the_pairs_that_trained_in_listen():
    eq = equalizer()
    eq.pinned[0] = True
    eq.ffe[:, rxeq.FFE_MAIN + 1] = 0.1
    eq.dfe[:, 0] = 0.2
    eq.mse = np.array([0.9, 0.1, 0.9, 0.5])
    kept = eq.restart_untrained()

    assert kept.tolist() == [True, True, False, True]
    for p in (0, 1, 3):
        assert eq.ffe[p, rxeq.FFE_MAIN + 1] == 0.1 and eq.dfe[p, 0] == 0.2
    assert np.array_equal(eq.ffe[2], UNIT) and np.all(eq.dfe[2] == 0.0)
    assert np.all(eq.mse == 0.0)


def test_a_restart_by_the_mean_starts_the_untrained_count_again():
    # pair 1 sees loud noise, but its line is dead for most of window 3, whose end restarts it by
    # the mean at a low MSE
    eq = equalizer()
    x = partner_input(7, 8 * WINDOW)
    x[1] = np.floor(np.random.default_rng(17).normal(0.0, 2.0, x.shape[1]) * 2048) / 2048
    x[1, 2 * WINDOW + 1024 : 3 * WINDOW + 64] = 0.0
    enter_eq(eq)
    counts = []
    for start in range(0, x.shape[1], 64):
        windows = len(eq.lock_means)
        eq.block(x[:, start : start + 64], NO_DATA)
        if len(eq.lock_means) > windows:
            counts.append(int(eq.lock_untrained[1]))

    restarts = [(symbol, pair, mean) for symbol, pair, action, mean in eq.lock_events if action == "restart"]
    assert [(symbol, pair) for symbol, pair, _ in restarts] == [(3 * WINDOW, 1), (7 * WINDOW, 1)]
    assert restarts[0][2] < rxeq.LOCK_CORR_MIN
    # two untrained windows before the restart by the mean do not count towards the next one
    assert counts == [1, 2, 0, 1, 2, 3, 0, 1]
    assert all(action != "turn" for _, _, action, _ in eq.lock_events)
