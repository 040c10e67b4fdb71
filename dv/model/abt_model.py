#!/usr/bin/env python3
"""Reference model of the receive chain, with its own link simulation.

Runs on a recorded testbench dump or on the model's own cable plant, and
reports per-pair slicer SNR and echo plus NEXT cancellation in dB.
"""

import argparse
import dataclasses
import json
import sys

import numpy as np

import abt_canceller
import abt_plant
import abt_rxeq
import abt_thp

BLOCK = abt_canceller.BLOCK
NUM_PAIRS = 4

# SEQUENCER STATES (seq_state_e)
ST_IDLE, ST_LISTEN, ST_AGC, ST_ECHO, ST_NEXT, ST_SILENT = 0, 1, 2, 3, 4, 5
ST_TIMING, ST_EQ, ST_EXCHANGE, ST_DATA, ST_RESTORE = 6, 7, 8, 9, 10
STATE_NAMES = {
    "IDLE": ST_IDLE,
    "LISTEN": ST_LISTEN,
    "AGC": ST_AGC,
    "ECHO": ST_ECHO,
    "NEXT": ST_NEXT,
    "SILENT": ST_SILENT,
    "TIMING": ST_TIMING,
    "EQ": ST_EQ,
    "EXCHANGE": ST_EXCHANGE,
    "DATA": ST_DATA,
    "RESTORE": ST_RESTORE,
}
PARTNER_TRAINS = (ST_TIMING, ST_EQ, ST_EXCHANGE)
BEFORE_EQ = (ST_IDLE, ST_LISTEN, ST_AGC, ST_ECHO, ST_NEXT, ST_SILENT, ST_TIMING)

# GEAR SCHEDULES: (shift0, blocks0, shift1, blocks1, shift_track), the register
# reset values. The registers count the durations in units of 16 blocks.
DEFAULT_GEARS = {
    "echo": (6, 384, 7, 128, 18),
    "next": (6, 512, 8, 512, 18),
    "ffe": (11, 320, 12, 640, 14),
    "dfe": (11, 320, 12, 640, 13),
    "agc": (6, 32, 8, 32, 10),
}

# STATE LENGTHS IN BLOCKS OF THE MODEL'S OWN LINK
# ECHO and NEXT follow their gears, and TIMING lasts the timing gear schedule.
# EQ is left at the first block end where both the short- and the long-term
# MSE of every pair are below the threshold, and times out at the block limit.
LIMIT_BLOCKS = 4096  # LIMIT.BLOCKS after reset
MSE_THRESH_EQ = 0x0A00 / 65536  # MSE_THRESH.EQ after reset, u0.16
SCHEDULE = [("ECHO", 512), ("NEXT", 1024), ("TIMING", 384), ("EQ", LIMIT_BLOCKS), ("EXCHANGE", 16), ("DATA", 256)]
DEFAULT_SCHEDULE = {"5g": SCHEDULE, "2g5": SCHEDULE}

# The canceller error reaches the error FFT in s11.4, 16 times its ADC value,
# so a register shift s is the model's step 2^-(s-4) in ADC LSB.
CANC_SHIFT_OFFSET = 4
# In DATA the s4.11 slicer error takes the place of r without rescaling, so
# one level of error counts as 2^7 ADC LSB.
SLICER_ERR_SCALE = 2.0 ** (11 - 4)

THROUGH_CURSOR = 4  # main cursor tap of the generated through responses
DC_TIME = 4096  # symbols, one-pole DC estimate while it is acquired
DC_TIME_DATA = 65536  # symbols, the slower estimate of DATA
DC_FRAC = 4  # s11.4
AGC_UNIT = 64.0  # ADC LSB per equalizer input unit at gain 1.0
AGC_CODE_ONE = 512  # u3.9
AGC_MAX = 8.0
AGC_TARGET_ONE = 256  # u4.8
AGC_TARGET_RESET = 0x200
AGC_BLOCKS = 64  # agc_blocks after reset
AGC_AVERAGE_MAX_BLOCKS = 32
MSE_ONE = 65536  # u0.16
MSE_JUMP = (0xB / 4, 0x1000 / MSE_ONE)  # MSE_THRESH.RATIO and FLOOR after reset
HOLD_BLOCKS = 8  # FREEZE.HOLD after reset
FFE_TAP_FRAC = 14  # s1.14

# mean magnitude of the equalizer input that puts pair A's main tap at 1.0
AGC_TARGETS = {
    ("short10m", "5g"): 0x240,
    ("short10m", "2g5"): 0x240,
    ("ref100m", "2g5"): 0x2A0,
    ("ref100m", "5g"): 0x340,
}

# Converter latency in symbol slots: rx_o carries the ADC sample of two slots
# earlier, and dac_data_o the precoder output of one slot earlier.
ADC_TO_RX = 2
TX_TO_DAC = 1

# Symbols from rx sample j to the equalizer output of that sample: the canceller
# sum (297 cycles at 5G, 356 at 2.5G), the AGC (2 slots) and the FFE (7 advances).
# A freeze that starts in block B therefore reaches the equalizer while it works
# on the samples of about block B - eq_lag_blocks(rate).
R_LATENCY = {"5g": 297, "2g5": 178}
AGC_SLOTS = 2
EQ_ADVANCES = 7
# The soft value of a symbol leaves main + 11 advances after its main sample
# enters the FFE (17 with the main tap at 6), and reaches the common RX strobe
# one cycle and the deskew unit's two later with zero deskew.
EQ_TO_SOFT = 11
SOFT_TO_STROBE = 3


def eq_lag_blocks(rate):
    return round((R_LATENCY[rate] + AGC_SLOTS + EQ_ADVANCES) / BLOCK)


def strobe_latency(rate, main):
    """Dump lines from the ADC line of a main sample to the RX strobe of its symbol."""
    return ADC_TO_RX + R_LATENCY[rate] + AGC_SLOTS + main + EQ_TO_SOFT + SOFT_TO_STROBE


def agc_average_blocks(agc_blocks):
    """Blocks at the end of the AGC window over which the held gain is averaged: the
    largest power of two not above half the window, at most 32."""
    blocks = 0
    size = 1
    while size <= min(agc_blocks // 2, AGC_AVERAGE_MAX_BLOCKS):
        blocks = size
        size *= 2
    return blocks


class ReceiveChain:
    """Canceller, AGC, equalizer and slicers of four pairs, fed block by block."""

    def __init__(
        self,
        rate="5g",
        echo_parts=None,
        gears=None,
        ffe_main=None,
        adaptation=abt_rxeq.SPECIFIED,
        agc_code=None,
        agc_target=AGC_TARGET_RESET,
        agc_blocks=AGC_BLOCKS,
        role="master",
        dfe_export=None,
        capture=None,
        mse_jump=MSE_JUMP,
        hold_blocks=HOLD_BLOCKS,
        eq_limit=abt_rxeq.EQ_LIMIT,
        ffe_limit=abt_rxeq.FFE_LIMIT,
        rx_polarity=None,
        **canceller_args,
    ):
        self.rate = rate
        self.echo_parts = echo_parts
        self.canceller_args = canceller_args
        self.canceller = abt_canceller.SpectralCanceller(rate, echo_parts, **canceller_args)
        # chain block in which the canceller's own block count started
        self.canceller_start = 0
        if ffe_main is not None:
            adaptation = dataclasses.replace(adaptation, main=ffe_main)
        self.eq = abt_rxeq.Equalizer(adaptation, ffe_limit=ffe_limit)
        if self.eq.start_unit is not None:
            self.eq.start_unit.cycles_per_symbol = 1 if rate == "5g" else 2
        # expected sign of each pair's largest FFE tap, from the receive polarity (1 inverted)
        if rx_polarity is not None:
            inverted = np.asarray(rx_polarity, dtype=bool)
            self.eq.expected_sign = np.where(inverted, abt_rxeq.POLARITY_INVERTED, abt_rxeq.POLARITY_NORMAL)
        self.eq_limit = eq_limit
        self.main = adaptation.main
        self.mse_jump = mse_jump
        self.eq.hold_blocks = hold_blocks
        self.gears = dict(DEFAULT_GEARS)
        self.gears.update(gears or {})
        self.role = role
        self.agc_blocks = agc_blocks
        self.agc_target = agc_target / AGC_TARGET_ONE
        # gain 1.0 after reset, or held at the block's own final codes
        self.agc_fixed = agc_code is not None
        self.agc = np.ones(NUM_PAIRS) if agc_code is None else np.asarray(agc_code, float) / AGC_CODE_ONE
        self.dc = np.zeros(NUM_PAIRS)
        self.block = 0
        self.state_prev = None
        self.state_now = None
        self.state_blocks = 0
        self.dfe_exported = False
        self.exported = np.zeros((NUM_PAIRS, abt_rxeq.DFE_TAPS))
        # taps that the block exported, which the partner precodes with
        self.forced_export = None
        if dfe_export is not None:
            self.forced_export = np.asarray(dfe_export, dtype=float) / (1 << abt_thp.THP_COEF_FRAC)
        # the block's own state at a capture boundary, loaded at that boundary
        self.capture = None
        if capture is not None:
            lag = eq_lag_blocks(rate)
            self.capture = {
                "block": int(capture["block"]),
                "done_block": int(capture.get("done_block", capture["block"])),
                "eq_block": int(capture["block"]) - lag,
                "eq_done_block": int(capture.get("done_block", capture["block"])) - lag,
                "ffe": np.asarray(capture["ffe"], dtype=float) / (1 << FFE_TAP_FRAC),
                "agc": np.asarray(capture["agc_gain_code"], dtype=float) / AGC_CODE_ONE,
                "dc": np.asarray(capture["dc"], dtype=float) / (1 << DC_FRAC) if "dc" in capture else None,
                "mse_lt": np.asarray(capture["mse_lt"], dtype=float) / MSE_ONE if "mse_lt" in capture else None,
            }
        self.agc_at_capture = None
        self.ffe_data_entry = None

        # logs, one entry per block
        self.r = []
        self.est = []
        self.soft = []
        self.dec = []
        self.err = []
        self.data = []
        self.states = []
        self.agc_log = []
        self.agc_sum = np.zeros(NUM_PAIRS)
        self.agc_count = 0
        self.agc_average = False
        self.frozen_log = []  # pairs frozen by an MSE jump at the end of each block

    def _shift(self, name):
        """Step shift of a loop: the schedule restarts at every state entry,
        the echo loop runs its second gear in NEXT, every loop tracks in DATA,
        and the FFE and DFE track from EXCHANGE on."""
        shift0, blocks0, shift1, _, track = self.gears[name]
        if self.state_now == ST_DATA:
            return track
        if name in ("ffe", "dfe") and self.state_now == ST_EXCHANGE:
            return track
        if name == "echo" and self.state_now == ST_NEXT:
            return shift1
        return shift0 if self.state_blocks < blocks0 else shift1

    def _controls(self, state):
        # A running timing loop pins pair A's main tap. The pin is set ahead of the pipeline
        # restart of LISTEN, which gives the pinned tap its sign.
        slave = self.role == "slave"
        self.eq.pinned[0] = slave and state not in (ST_IDLE, ST_SILENT)
        if state != self.state_prev:
            self.state_blocks = 0
            if state in (ST_LISTEN, ST_AGC):
                self._pipe_restart(keep_trained=slave and state == ST_AGC)
            if state == ST_EXCHANGE:
                if self.forced_export is not None:
                    self.eq.dfe = self.forced_export.copy()
                self.exported = self.eq.dfe.copy()
                self.dfe_exported = True
            if state in BEFORE_EQ:
                self.dfe_exported = False
            if state == ST_EQ and self.eq.start_unit is not None:
                self.eq.start_unit.reset()
            if state == ST_EQ:
                self.eq.lock_reset()
            if state == ST_DATA:
                self.ffe_data_entry = self.eq.ffe.copy()
        self.state_now = state
        listening = state == ST_LISTEN and slave

        # Every loop is frozen from a capture boundary until the capture is done.
        # The equalizer sees the freeze some blocks of samples earlier than the
        # cancellers, and takes the captured FFE and AGC gain there.
        cap = self.capture
        frozen = cap is not None and cap["block"] <= self.block < cap["done_block"]
        eq_frozen = cap is not None and cap["eq_block"] <= self.block < cap["eq_done_block"]
        if cap is not None and self.block == cap["eq_block"]:
            self.agc_at_capture = self.agc.copy()
            self.eq.load_ffe(cap["ffe"])
            if cap["mse_lt"] is not None:
                self.eq.mse_lt = cap["mse_lt"].copy()
            self.agc = cap["agc"].copy()
            self.agc_fixed = True
        if cap is not None and self.block == cap["block"] and cap["dc"] is not None:
            self.dc = cap["dc"].copy()

        self.dc_adapt = (state in (ST_AGC, ST_DATA) or listening) and not frozen
        self.dc_time = DC_TIME_DATA if state == ST_DATA else DC_TIME
        agc_window = (state == ST_TIMING or listening) and not self.agc_fixed
        self.agc_adapt = agc_window and self.state_blocks < self.agc_blocks
        self.mu_agc = 2.0 ** -self._shift("agc")
        # The gain held after the window is the mean of the gain over its last blocks
        # (converter note, AGC).
        average = agc_average_blocks(self.agc_blocks)
        was_averaging = self.agc_average
        self.agc_average = self.agc_adapt and average > 0 and self.state_blocks >= self.agc_blocks - average
        count = self.agc_count
        if was_averaging and not self.agc_average and count > 0 and count & (count - 1) == 0:
            self.agc = self.agc_sum / count
        if not self.agc_average:
            self.agc_sum = np.zeros(NUM_PAIRS)
            self.agc_count = 0

        canc = self.canceller
        canc.adapt_echo = state in (ST_ECHO, ST_NEXT, ST_DATA) and not frozen
        canc.adapt_next = state in (ST_NEXT, ST_DATA) and not frozen
        canc.mu_echo = 2.0 ** -(self._shift("echo") - CANC_SHIFT_OFFSET) if canc.adapt_echo else 0.0
        canc.mu_next = 2.0 ** -(self._shift("next") - CANC_SHIFT_OFFSET) if canc.adapt_next else 0.0

        eq = self.eq
        eq.held = eq_frozen
        eq.adapt_ffe = (state in PARTNER_TRAINS + (ST_DATA,) or listening) and not eq_frozen
        eq.adapt_dfe = (state in (ST_TIMING, ST_EQ) or listening) and not self.dfe_exported and not eq_frozen
        eq.start_enable = state == ST_EQ and not eq_frozen
        eq.lock_enable = state == ST_EQ
        eq.mu_ffe = 2.0 ** -self._shift("ffe")
        eq.mu_dfe = 2.0 ** -self._shift("dfe")
        start = self.eq.adaptation.start
        if start is not None and start.track_after:
            eq.mu_ffe_started = 2.0 ** -self.gears["ffe"][4]
            eq.mu_dfe_started = 2.0 ** -self.gears["dfe"][4]
        # in DATA a jump of the MSE over its long-term value freezes the pair
        eq.jump_levels = (*self.mse_jump, MSE_THRESH_EQ) if state == ST_DATA else None
        canc.frozen_rx = eq.frozen.copy()
        self.equalizing = state in PARTNER_TRAINS + (ST_DATA, ST_RESTORE) or listening

    def _agc_output(self, r, gain):
        """Equalizer input: r times the gain over 64, saturated to the s5.11 range.

        With the input format on, r is rounded to s11.4, the gain truncated to
        its u3.9 code, and the product rounded half up to s5.11, as in the
        converter note.
        """
        if not self.eq.formats.input:
            return np.clip(r * gain / AGC_UNIT, -self.eq_limit, self.eq_limit)
        r_code = np.floor(r * (1 << DC_FRAC) + 0.5)
        gain_code = np.floor(gain * AGC_CODE_ONE)
        top = self.eq_limit - 2.0**-abt_rxeq.EQ_FRAC
        return np.clip(np.floor((r_code * gain_code + 128) / 256) / (1 << abt_rxeq.EQ_FRAC), -self.eq_limit, top)

    def _pipe_restart(self, keep_trained=False):
        # A slave keeps the equalizer taps that LISTEN trained, on every pair that trained there.
        if keep_trained:
            self.eq.restart_untrained()
        else:
            self.eq.restart()
        self.canceller = abt_canceller.SpectralCanceller(self.rate, self.echo_parts, **self.canceller_args)
        self.canceller_start = self.block

    def process_block(self, adc, dac, state, data_mode, reference=None):
        """One block: adc and dac are (4, 64), data_mode is (4, 64) booleans.

        reference, if given, holds the partner's training levels aligned with
        the equalizer output (NaN where unknown).
        """
        self._controls(state)
        if self.dc_adapt:
            x = np.zeros_like(adc, dtype=float)
            for j in range(BLOCK):
                x[:, j] = adc[:, j] - self.dc
                self.dc += (adc[:, j] - self.dc) / self.dc_time
        else:
            x = adc - self.dc[:, None]

        est = self.canceller.estimate(dac)
        r = x - est
        if state in (ST_ECHO, ST_NEXT):
            self.canceller.push_error(self.block - self.canceller_start, r)
            # the DC estimate integrates the cancelled signal (converter note, Trim in ECHO and NEXT)
            trimmed = ~self.canceller.frozen_rx
            self.dc[trimmed] += r[trimmed].sum(axis=1) / DC_TIME

        # agc on the mean magnitude of the equalizer input
        if self.agc_adapt:
            eq_in = np.zeros_like(r)
            for j in range(BLOCK):
                eq_in[:, j] = self._agc_output(r[:, j], self.agc)
                step = (self.agc_target - np.abs(eq_in[:, j])) * self.mu_agc
                self.agc = np.clip(self.agc + step, 0.0, AGC_MAX)
                if self.agc_average:
                    self.agc_sum += self.agc
                    self.agc_count += 1
        else:
            eq_in = self._agc_output(r, self.agc[:, None])

        soft = np.zeros((NUM_PAIRS, BLOCK))
        dec = np.zeros((NUM_PAIRS, BLOCK))
        err = np.zeros((NUM_PAIRS, BLOCK))
        if self.equalizing:
            soft, dec, err = self.eq.block(eq_in, data_mode, reference)
        else:
            self.eq.idle(eq_in)

        self.r.append(r)
        self.est.append(est)
        self.soft.append(soft)
        self.dec.append(dec)
        self.err.append(err)
        self.data.append(data_mode)
        self.states.append(state)
        self.agc_log.append(self.agc.copy())
        self.frozen_log.append(self.eq.frozen.copy())

        # data-mode canceller error, aligned with the previous block's samples
        if state == ST_DATA and self.block >= 1 and self.states[-2] == ST_DATA:
            joined = np.concatenate([self.err[-2], err], axis=1)
            aligned = joined[:, self.main : self.main + BLOCK] * SLICER_ERR_SCALE
            self.canceller.push_error(self.block - 1 - self.canceller_start, aligned)

        self.state_prev = state
        self.state_blocks += 1
        self.block += 1

    def run(self, adc, dac, states, data_mode, reference=None):
        blocks = adc.shape[1] // BLOCK
        for m in range(blocks):
            s = slice(m * BLOCK, (m + 1) * BLOCK)
            ref = None if reference is None else reference[:, s]
            self.process_block(adc[:, s], dac[:, s], int(states[m * BLOCK]), data_mode[:, s], ref)

    # MEASUREMENTS
    def blocks_in(self, state):
        return [m for m, s in enumerate(self.states) if s == state]

    def cancellation_db(self, xtalk, blocks):
        """Echo plus NEXT power over the power left after cancellation, per pair."""
        comp = np.concatenate([xtalk[:, m * BLOCK : (m + 1) * BLOCK] for m in blocks], axis=1)
        est = np.concatenate([self.est[m] for m in blocks], axis=1)
        return 10 * np.log10(np.sum(comp**2, axis=1) / np.sum((comp - est) ** 2, axis=1))

    def snr_db(self, blocks):
        # from the soft value, as the testbench measures the block
        err = np.concatenate([self.soft[m] - self.dec[m] for m in blocks], axis=1)
        data = np.concatenate([self.data[m] for m in blocks], axis=1)
        out = np.zeros(NUM_PAIRS)
        for p in range(NUM_PAIRS):
            out[p] = abt_rxeq.snr_db(err[p][data[p]])
        return out


# LINK SIMULATION
def schedule_states(schedule):
    return np.concatenate([np.full(blocks * BLOCK, STATE_NAMES[name]) for name, blocks in schedule])


def simulate_link(
    channel,
    schedule,
    seed=1,
    gears=None,
    echo_parts=None,
    noise=True,
    aided=False,
    agc_target=None,
    eq_threshold=MSE_THRESH_EQ,
    **chain_args,
):
    """Trains and runs the model over its own cable plant, as a master.

    EQ lasts at most its length in the schedule and ends at the first block end
    at which the short- and the long-term MSE of every pair are below
    eq_threshold (None keeps the full length). A link whose EQ times out stops there, as the block falls
    back, and the result has eq_timeout set. The partner precodes DATA with the
    model's exported DFE taps. With aided set, the equalizer trains on the
    partner's known PAM2 levels instead of its own decisions. Returns a dict
    with the chain, the inputs it saw (states, adc, dac), the echo and NEXT
    component (xtalk), the partner's PAM16 codes, the partner's training level
    at the ADC sample of its main cursor (cursor, zero where none), the sample
    of the first precoded symbol per pair and the EQ length in blocks.
    """
    rng = np.random.default_rng(seed)
    states = schedule_states(schedule)
    total = len(states)
    if agc_target is None:
        agc_target = AGC_TARGETS.get((channel.name, channel.rate), AGC_TARGET_RESET)

    # Signals for the longest schedule. Every state from TIMING to EXCHANGE
    # sends PAM2 both ways, so a shorter EQ keeps a prefix of them.
    train = rng.choice([-1, 1], size=(NUM_PAIRS, total)) * abt_rxeq.TRAIN_LEVEL
    local_codes = rng.integers(0, 16, size=(NUM_PAIRS, total))
    local = np.where(np.isin(states, (ST_AGC, ST_ECHO, ST_NEXT) + PARTNER_TRAINS), train, 0.0)
    local = (local * (1 << abt_thp.DAC_FRAC)).astype(np.int64)
    silent_partner = np.isin(states, (ST_ECHO, ST_NEXT, ST_AGC, ST_IDLE))
    partner_train = rng.choice([-1, 1], size=(NUM_PAIRS, total)) * abt_rxeq.TRAIN_LEVEL
    partner = np.where(silent_partner, 0.0, partner_train)
    partner = (partner * (1 << abt_thp.DAC_FRAC)).astype(np.int64)
    partner_codes = rng.integers(0, 16, size=(NUM_PAIRS, total))
    noise_samples = channel.noise(seed + 1000, total) if noise else None
    chain = ReceiveChain(channel.rate, echo_parts, gears, agc_target=agc_target, **chain_args)

    def inputs(states):
        data_start = int(np.argmax(states == ST_DATA)) if np.any(states == ST_DATA) else len(states)
        first_sample = [data_start + channel.delay[p] + THROUGH_CURSOR for p in range(NUM_PAIRS)]
        length = len(states)
        cursor = np.zeros((NUM_PAIRS, length))
        for p in range(NUM_PAIRS):
            lag = channel.delay[p] + THROUGH_CURSOR
            cursor[p, lag:] = np.where(partner[p, : length - lag] != 0, partner_train[p, : length - lag], 0)
            cursor[p, first_sample[p] :] = 0
        data_mode = precode_mask(first_sample, chain.main, length)
        reference = training_reference(cursor, chain.main) if aided else None
        return data_start, first_sample, cursor, data_mode, reference

    # training, block by block for the EQ exit
    data_start, first_sample, cursor, data_mode, reference = inputs(states)
    adc, xtalk = channel.adc(local[:, :data_start], partner[:, :data_start], noise_samples)
    eq_blocks = 0
    timeout = False
    m = 0
    while m * BLOCK < data_start:
        s = slice(m * BLOCK, (m + 1) * BLOCK)
        state = int(states[m * BLOCK])
        chain.process_block(adc[:, s], local[:, s], state, data_mode[:, s], None if reference is None else reference[:, s])
        m += 1
        if state != ST_EQ:
            continue
        eq_blocks += 1
        leaving = eq_threshold is not None and bool(
            np.all(chain.eq.mse < eq_threshold) and np.all(chain.eq.mse_lt < eq_threshold)
            and chain.eq.start_done
        )
        still_eq = m * BLOCK < len(states) and states[m * BLOCK] == ST_EQ
        if leaving and still_eq:
            # the rest of the schedule follows this block end
            after = int(np.argmax((states[m * BLOCK :] != ST_EQ))) + m * BLOCK
            states = np.concatenate([states[: m * BLOCK], states[after:]])
            total = len(states)
            data_start, first_sample, cursor, data_mode, reference = inputs(states)
        elif not leaving and eq_threshold is not None and not still_eq:
            timeout = True
            break
    result = {
        "chain": chain,
        "states": states[: m * BLOCK],
        "adc": adc,
        "dac": local[:, : m * BLOCK],
        "xtalk": xtalk,
        "partner_codes": partner_codes,
        "cursor": cursor,
        "first_sample": first_sample,
        "eq_blocks": eq_blocks,
        "eq_timeout": timeout,
    }
    if timeout or data_start >= total:
        return result

    # precoders from the exported taps
    local, partner, partner_codes = local[:, :total], partner[:, :total], partner_codes[:, :total]
    taps = abt_thp.coef_to_int(chain.exported)
    for p in range(NUM_PAIRS):
        pre_partner = abt_thp.Precoder(taps[p])
        partner[p, data_start:] = pre_partner.run(abt_thp.level_of_code(partner_codes[p, data_start:]))
        pre_local = abt_thp.Precoder(taps[p])
        local[p, data_start:] = pre_local.run(abt_thp.level_of_code(local_codes[p, data_start:total]))
    adc, xtalk = channel.adc(local, partner, noise_samples)
    chain.run(adc[:, data_start:], local[:, data_start:], states[data_start:], data_mode[:, data_start:])
    result.update(states=states, adc=adc, dac=local, xtalk=xtalk, partner_codes=partner_codes)
    return result


def precode_mask(first_sample, main, total):
    """Equalizer outputs that are sliced as PAM16, per pair."""
    mask = np.zeros((NUM_PAIRS, total), dtype=bool)
    for p, first in enumerate(first_sample):
        mask[p, first + main :] = True
    return mask


def training_reference(cursor, main):
    """Partner training levels aligned with the equalizer output, NaN where none."""
    ref = np.full(cursor.shape, np.nan)
    ref[:, main:] = np.where(cursor[:, :-main] != 0, cursor[:, :-main], np.nan)
    return ref


# RECORDED DUMPS
def load_dump(path):
    """Columns: state, adc0..3, dac0..3, then optionally soft0..3 and code0..3,
    then optionally cursor0..3."""
    table = np.loadtxt(path, comments="#", dtype=np.int64, ndmin=2)
    out = {"states": table[:, 0], "adc": table[:, 1:5].T, "dac": table[:, 5:9].T}
    if table.shape[1] >= 17:
        out["soft"] = table[:, 9:13].T
        out["code"] = table[:, 13:17].T
    if table.shape[1] >= 21:
        out["cursor"] = table[:, 17:21].T
    return out


def write_dump(path, states, adc, dac, soft=None, code=None, cursor=None):
    """Writes the dump format that load_dump reads."""
    columns = [states[None, :], adc, dac]
    header = "state adc0..3 dac0..3"
    if soft is not None:
        columns += [soft, code]
        header += " soft0..3 code0..3"
    if cursor is not None:
        columns.append(cursor)
        header += " cursor0..3"
    table = np.concatenate(columns, axis=0).T.astype(np.int64)
    np.savetxt(path, table, fmt="%d", header=header)


def port_framing(dump):
    """Moves port samples into the canceller's framing.

    Sample i of block n is the DAC code of line 64n + i + TX_TO_DAC and the ADC
    code of line 64n + i - ADC_TO_RX. Returns adc and dac of equal length.
    """
    adc = np.concatenate([np.zeros((NUM_PAIRS, ADC_TO_RX), dtype=np.int64), dump["adc"]], axis=1)
    dac = dump["dac"][:, TX_TO_DAC:]
    length = min(adc.shape[1], dac.shape[1])
    return adc[:, :length], dac[:, :length]


def rtl_snr_db(soft, code, valid):
    """Slicer SNR from the block's own soft values and decisions."""
    wrapped = abt_thp.receive_modulo(soft) / (1 << abt_thp.SOFT_FRAC)
    err = wrapped - abt_thp.level_of_code(code)
    return np.array([abt_rxeq.snr_db(err[p][valid[p]]) for p in range(NUM_PAIRS)])


def chain_from_meta(meta, formats=abt_rxeq.SPECIFIED_FORMATS):
    gears = {name: tuple(value) for name, value in meta.get("gears", {}).items()}
    agc_target = meta.get("agc_target")
    if agc_target is None:
        agc_target = AGC_TARGETS.get((meta.get("channel"), meta.get("rate", "5g")), AGC_TARGET_RESET)
    return ReceiveChain(
        meta.get("rate", "5g"),
        meta.get("echo_parts"),
        gears,
        ffe_main=meta.get("ffe_main"),
        adaptation=dataclasses.replace(abt_rxeq.SPECIFIED, formats=formats),
        agc_code=meta.get("agc_gain_code"),
        agc_target=agc_target,
        agc_blocks=meta.get("agc_blocks", AGC_BLOCKS),
        role=meta.get("role", "master"),
        dfe_export=meta.get("dfe_export"),
        capture=meta.get("capture"),
        rx_polarity=meta.get("rx_polarity"),
    )


def snr_blocks(chain, meta, ports):
    """Blocks over which the model's SNR is taken, and the dump lines of the block's own.

    Without a window in the JSON file both are the second half of DATA. With
    snr_lines, the dump lines of the testbench's own SNR window on the RX
    strobe, the model takes the blocks whose main samples lie in that window
    moved back by the receive latency.
    """
    data_blocks = chain.blocks_in(ST_DATA)
    if "snr_lines" not in meta:
        window = data_blocks[len(data_blocks) // 2 :]
        if not window:
            return [], None
        return window, (window[0] * BLOCK, (window[-1] + 1) * BLOCK)
    first, last = meta["snr_lines"]
    latency = strobe_latency(chain.rate, chain.main) if ports else 0
    start = first - latency + (ADC_TO_RX if ports else 0)
    end = last - latency + (ADC_TO_RX if ports else 0)
    window = [m for m in data_blocks if m * BLOCK >= start and (m + 1) * BLOCK <= end]
    return window, (first, last)


def replay_dump(dump, meta, formats):
    """The chain run over the dump with the given equalizer formats, and its framing."""
    chain = chain_from_meta(meta, formats)
    ports = meta.get("framing", "ports") == "ports"
    cursor = dump.get("cursor") if meta.get("aided", False) else None
    if ports:
        adc, dac = port_framing(dump)
        first = [s + ADC_TO_RX for s in meta["precode_sample"]]
        if cursor is not None:
            cursor = np.concatenate([np.zeros((NUM_PAIRS, ADC_TO_RX), dtype=np.int64), cursor], axis=1)
    else:
        adc, dac = dump["adc"], dump["dac"]
        first = meta["precode_sample"]
    total = adc.shape[1] // BLOCK * BLOCK
    states = dump["states"][:total]
    data_mode = precode_mask(first, chain.main, total)
    reference = None
    if cursor is not None:
        reference = training_reference(cursor[:, :total].astype(float), chain.main)
    chain.run(adc[:, :total], dac[:, :total], states, data_mode, reference)
    return chain, ports, dac, total, states


def run_dump(dump_path, meta_path):
    """Report of the double-precision model on the dump, with the formats model's SNR beside it.

    Every key but model_formats_* comes from the double-precision run, the
    equalizer without the formats of the notes (abt_rxeq.EXACT).
    """
    with open(meta_path) as fh:
        meta = json.load(fh)
    dump = load_dump(dump_path)
    chain, ports, dac, total, states = replay_dump(dump, meta, abt_rxeq.EXACT)
    specified, _, _, _, _ = replay_dump(dump, meta, abt_rxeq.SPECIFIED_FORMATS)

    report = {}
    window, lines = snr_blocks(chain, meta, ports)
    if window:
        report["model_snr_db"] = chain.snr_db(window).round(2).tolist()
        report["model_snr_blocks"] = [window[0], window[-1] + 1]
        frozen = np.array([chain.frozen_log[m] for m in window])
        report["model_frozen_fraction"] = frozen.mean(axis=0).round(3).tolist()
    formats_window, _ = snr_blocks(specified, meta, ports)
    if formats_window:
        report["model_formats_snr_db"] = specified.snr_db(formats_window).round(2).tolist()
        frozen = np.array([specified.frozen_log[m] for m in formats_window])
        report["model_formats_frozen_fraction"] = frozen.mean(axis=0).round(3).tolist()
    if "soft" in dump and window:
        valid = np.zeros((NUM_PAIRS, total), dtype=bool)
        valid[:, lines[0] : lines[1]] = True
        valid &= states[None, :] == ST_DATA
        report["rtl_snr_db"] = rtl_snr_db(dump["soft"][:, :total], dump["code"][:, :total], valid).round(2).tolist()
    if "channel" in meta:
        channel = abt_plant.Channel(meta["channel"], meta.get("rate", "5g"))
        xtalk = channel.crosstalk(dac[:, :total].astype(float))
        if ports:
            # the echo of line k lands in the ADC code of line k, which is rx sample k + ADC_TO_RX
            shift = ADC_TO_RX + TX_TO_DAC
            xtalk = np.concatenate([np.zeros((NUM_PAIRS, shift)), xtalk[:, : total - shift]], axis=1)
        for name, state in (("next", ST_NEXT), ("data", ST_DATA)):
            blocks = chain.blocks_in(state)[-16:]
            if blocks:
                report[f"cancellation_{name}_db"] = chain.cancellation_db(xtalk, blocks).round(2).tolist()
    report["agc_gain_code"] = np.round(chain.agc * AGC_CODE_ONE).astype(int).tolist()
    if chain.agc_at_capture is not None:
        report["model_agc_gain_code"] = np.round(chain.agc_at_capture * AGC_CODE_ONE).astype(int).tolist()
    report["ffe_main"] = chain.main
    report["model_frozen_symbols"] = chain.eq.frozen_symbols.tolist()
    report["dfe_export"] = abt_thp.coef_to_int(chain.exported).tolist()
    return report


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dump", help="testbench dump, one symbol per line")
    parser.add_argument("--meta", help="JSON sidecar of the dump (see doc/model.rst)")
    parser.add_argument("--channel", default="ref100m", help="own simulation: channel name")
    parser.add_argument("--rate", default="5g", choices=["5g", "2g5"])
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    if args.dump:
        report = run_dump(args.dump, args.meta)
    else:
        channel = abt_plant.Channel(args.channel, args.rate)
        link = simulate_link(channel, DEFAULT_SCHEDULE[args.rate], args.seed)
        chain, xtalk = link["chain"], link["xtalk"]
        data_blocks = chain.blocks_in(ST_DATA)
        report = {
            "cancellation_next_db": chain.cancellation_db(xtalk, chain.blocks_in(ST_NEXT)[-16:]).round(2).tolist(),
            "cancellation_data_db": chain.cancellation_db(xtalk, data_blocks[-16:]).round(2).tolist(),
            # the model's own link runs in the specified formats
            "model_formats_snr_db": chain.snr_db(data_blocks[len(data_blocks) // 2 :]).round(2).tolist(),
        }
    json.dump(report, sys.stdout, indent=1)
    print()
    return 0


if __name__ == "__main__":
    sys.exit(main())
