"""Double-precision receive equalizer: FFE, training DFE, modulo and slicers."""

from dataclasses import dataclass

import numpy as np

NUM_PAIRS = 4
FFE_TAPS = 32
DFE_TAPS = 24
FFE_MAIN = 10  # main-cursor tap of the receive equalizer note
PINNED_MAIN = 1.0  # main tap of a pinned pair
FFE_GAIN = 4.0  # the input is a quarter of the level
TRAIN_LEVEL = 9.0  # PAM2 training levels are -9 and +9
EQ_LIMIT = 32.0  # s5.11 input
ERR_LIMIT = 16.0  # s4.11 slicer error
START_LIMIT = 16.0  # s4.11 start input
FFE_LIMIT = 2.0  # s1.14 taps
DFE_LIMIT = 8.0  # s3.10 taps
OUT_LIMIT = 128.0  # s7.11 y and z
PAM16_POWER = 85.0  # mean square of the levels -15..15
MSE_SHIFT = 7  # short-term MSE, about 128 symbols
MSE_LT_SHIFT = 13  # long-term MSE, about 8192 symbols

# PAIRS THAT DO NOT FOLLOW THE PARTNER (receive equalizer note)
LOCK_WINDOW = 8192  # decisions per detector window, from the entry to EQ
LOCK_CORR_MIN = 4.5  # mean of y a / 9 in levels under which a pair restarts
LOCK_MSE_MAX = 0.25  # short-term MSE (0x4000) under which the detector acts
UNTRAINED_MSE_MIN = 0.75  # short-term MSE (0xC000) of decisions that do not follow the partner
UNTRAINED_WINDOWS = 4  # window ends in a row at that MSE before a restart
LOCK_Y_FRAC = 4  # y enters the correlation in s7.4
POLARITY_NORMAL = 1  # expected sign of the FFE tap of the largest magnitude
POLARITY_INVERTED = -1


def pinned_main(expected_sign):
    """Main tap of a pinned pair, which takes the expected sign of its receive polarity."""
    return PINNED_MAIN * expected_sign

# FIXED-POINT FORMATS (receive equalizer note, Formats), fraction bits
EQ_FRAC = 11  # eq_i, s5.11
LINE_FRAC = 9  # FFE delay line, top 15 bits of eq_i
LMS_SAMPLE_FRAC = 7  # FFE LMS sample, s5.7
FFE_ACC_FRAC = 26  # FFE tap accumulator, s1.26
FFE_PORT_FRAC = 14  # ffe_taps_o and loads, s1.14
FFE_FILTER_FRAC = 12  # taps in the filter, top 14 bits of s1.14
FFE_PAIR_FRAC = 14  # sum of two filter products, s8.14
DFE_ACC_FRAC = 20  # DFE tap accumulator, s3.20
DFE_PORT_FRAC = 10  # dfe_taps_o, the filter and loads, s3.10
OUT_FRAC = 11  # y and z, s7.11
ERR_LMS_FRAC = 10  # FFE LMS error, s1.10
SOFT_FRAC = 7  # soft_o, s4.7

# An error reaches the FFE output 10 symbols and the DFE output 6 symbols after its own.
FFE_LMS_DELAY = 10
DFE_LMS_DELAY = 6
LMS_PHASES = 8  # every tap is updated once in 8 symbols


def floor_to(value, frac):
    """Rounds down to a multiple of 2^-frac (truncation of the lower bits)."""
    return np.floor(np.asarray(value) * 2.0**frac) / 2.0**frac


def round_to(value, frac):
    """Rounds half up to a multiple of 2^-frac."""
    return np.floor(np.asarray(value) * 2.0**frac + 0.5) / 2.0**frac


@dataclass(frozen=True)
class Formats:
    """Quantizations of the receive equalizer and converter notes, one switch each.

    input: eq_i rounded to s5.11 from r in s11.4 and the u3.9 gain, the
    filter taking its top 15 bits and the start saturating it to s4.11.
    taps: FFE accumulators in s1.26, the filter using the top 14 bits of
    s1.14. sums: the sum of the products of taps 2i and 2i + 1 truncated to
    s8.14 ahead of the adder tree. output: y and z rounded to s7.11,
    the slicer error saturated to s4.11. dfe: DFE accumulators in s3.20, the
    filter and export using s3.10. lms: FFE error in s1.10, sample in s5.7,
    both steps shifted with rounding down into the accumulators. soft: soft_o
    rounded to s4.7, and the slicer SNR measured on it as the testbench does.
    start: the least-squares loads rounded to s1.14 and s3.10.
    """

    input: bool = True
    taps: bool = True
    sums: bool = True
    output: bool = True
    dfe: bool = True
    lms: bool = True
    soft: bool = True
    start: bool = True


SPECIFIED_FORMATS = Formats()
EXACT = Formats(False, False, False, False, False, False, False, False)


@dataclass(frozen=True)
class Adaptation:
    """FFE and DFE start-up and LMS, as the receive equalizer note specifies them.

    main is the tap set to 1.0 at restart. In phase n mod phases the FFE updates
    FFE_TAPS / phases taps and the DFE DFE_TAPS / phases taps. An update reaches
    the output ffe_delay (dfe_delay) symbols after the symbol whose error it
    uses. The FFE error is clipped to +-err_clip. formats switches the
    fixed-point formats of the notes, all on in the specified equalizer.
    """

    main: int = FFE_MAIN
    phases: int = LMS_PHASES
    ffe_delay: int = FFE_LMS_DELAY
    dfe_delay: int = DFE_LMS_DELAY
    err_clip: float = 2.0
    start: "Start | None" = None
    formats: Formats = SPECIFIED_FORMATS


@dataclass(frozen=True)
class Start:
    """Least-squares start of the FFE and DFE in EQ, from a channel identified on the decisions.

    Each pass identifies G(l) = E[u(n) s(n-l)] for l = -pre_lags..post_lags,
    with u the FFE input in levels and s the sign of the training decision of
    output n, by LMS on the signs with step 2^-id_shift over window symbols.
    The noise is the mean square residual over the second half of the window.
    The FFE of the MMSE-DFE of that channel is then solved by iterations of
    conjugate gradients and loaded with the DFE taps that follow from it.
    With serial set the pairs take their windows in turn and share one
    solver that needs solve_cycles per pair. The identification holds its
    taps until the solver has read them (read_cycles after the solve
    starts), and the next pair's history fills for prime symbols from that
    start, so the next window opens only after both. With track_after set the loops
    of a pair take the tracking steps of DATA once its last pass has loaded,
    because the gradient noise of the EQ gears costs pair 1 at 5G over 1 dB.
    """

    passes: int = 2
    window: int = 8192
    pre_lags: int = FFE_TAPS - 1
    post_lags: int = 256
    id_shift: int = 9
    iterations: int = 48
    serial: bool = True
    track_after: bool = True  # a pair's loops run at the tracking steps after its last load
    solve_cycles: int = 22892  # one pair: 48 iterations and the autocorrelation on 8 multipliers
    pin_cycles: int = 443  # the first iteration of a solve with the main tap pinned
    read_cycles: int = 1453  # the solver's two reads of the identified taps
    prime: int = 320  # symbols of a newly selected pair before its window


SPECIFIED = Adaptation(start=Start())
LS_START = SPECIFIED
LMS_ONLY = Adaptation()  # no start, the equalizer trains by LMS alone


def identify_lags(start):
    return np.arange(-start.pre_lags, start.post_lags + 1)


def solve_start(g, noise, lags, iterations, pin=None, main=FFE_MAIN):
    """FFE taps (per level of input) and DFE taps (symbol units) of the MMSE-DFE of channel g.

    The product with A = H_f H_f^T + noise I uses the autocorrelation of g
    for H H^T, less the DFE columns, so no matrix is needed. With pin given
    the FFE tap main is held at that value and the others minimize the error
    with it: the iterations run on the other taps, from the residual
    b - A x of x holding the pin alone.
    """
    table = dict(zip(lags.tolist(), g))
    tap = lambda l: table.get(int(l), 0.0)
    auto = np.array([float(np.dot(g[k:], g[: len(g) - k])) for k in range(FFE_TAPS)])
    lag_index = np.abs(np.subtract.outer(np.arange(FFE_TAPS), np.arange(FFE_TAPS)))
    cols = np.arange(1, DFE_TAPS + 1)
    h_dfe = np.array([[tap(i - k) for i in cols] for k in range(FFE_TAPS)])
    target = TRAIN_LEVEL * np.array([tap(-k) for k in range(FFE_TAPS)])

    def product(p):
        return auto[lag_index] @ p - h_dfe @ (h_dfe.T @ p) + noise * p

    free = np.ones(FFE_TAPS)
    x = np.zeros(FFE_TAPS)
    r = target.copy()
    if pin is not None:
        free[main] = 0.0
        x[main] = pin
        r = (target - product(x)) * free
    p = r.copy()
    rr = float(r @ r)
    for _ in range(iterations):
        ap = product(p) * free
        curvature = float(p @ ap)
        if rr == 0.0 or curvature == 0.0:
            # a dead line identifies no channel and solves to no taps beyond the pin
            break
        alpha = rr / curvature
        x += alpha * p
        r -= alpha * ap
        rr_new = float(r @ r)
        if rr_new == 0.0:
            break
        p = r + (rr_new / rr) * p
        rr = rr_new
    dfe = (x @ h_dfe) / TRAIN_LEVEL
    return x, dfe


class StartUnit:
    """Channel identification and solve, run while the start is enabled.

    In the serial schedule one pair is identified at a time, in pair order,
    and the next window opens as soon as one closes. The single solver takes
    solve_cycles per pair, in window order, and the taps of a pair are
    loaded when its solve ends. Otherwise every pair is identified and
    loaded together.
    """

    def __init__(self, start):
        self.start = start
        self.lags = identify_lags(start)
        self.span = len(self.lags)
        self.cycles_per_symbol = 1
        self.pinned = np.zeros(NUM_PAIRS, dtype=bool)  # main taps held, read as each solve starts
        self.pin_sign = np.full(NUM_PAIRS, POLARITY_NORMAL)  # sign of each held main tap
        self.main = FFE_MAIN
        self.reset()

    def reset(self):
        self.g = np.zeros((NUM_PAIRS, self.span))
        self.signs = np.zeros((NUM_PAIRS, self.span))  # s(n - j), newest first
        self.line = np.zeros((NUM_PAIRS, self.start.pre_lags + 1))  # u(n - j), newest first
        self.count = 0
        self.square = np.zeros(NUM_PAIRS)
        self.windows_done = 0
        self.loads_done = 0
        self.symbol = 0
        self.solver_free = 0
        self.pending = []  # (symbol of the load, pair, ffe, dfe)
        self.load_symbols = []
        self.loads_of = np.zeros(NUM_PAIRS, dtype=int)
        self.open_at = self.start.prime if self.start.serial else 0
        # serial schedule: windows still owed to each pair, and the pair whose history fills
        # or whose window is open (None once no pair owes one)
        self.owed = np.full(NUM_PAIRS, self.start.passes)
        self.selected = 0
        self.restarts = []  # (symbol, pair, a solve of the pair was in flight)
        self.load_pairs = []  # pair of each load, beside load_symbols
        self.read_until = 0  # the identification holds its taps for the solver until then

    @property
    def final(self):
        """Pairs whose last pass has loaded."""
        return self.loads_of >= self.start.passes

    @property
    def windows(self):
        return self.start.passes * (NUM_PAIRS if self.start.serial else 1)

    @property
    def done(self):
        if self.start.serial:
            return self.selected is None and not self.pending
        return self.loads_done >= self.windows

    def restart(self, pair):
        """The pair owes every pass again: its open window is dropped and opened again
        after the prime symbols, and its solve in flight is not loaded. The solver still
        runs that solve to its end, so the next solve waits for it."""
        if not self.start.serial:
            raise NotImplementedError("a pair restart is specified for the serial schedule only")
        void = any(load[1] == pair for load in self.pending)
        self.restarts.append((self.symbol, pair, void))
        self.owed[pair] = self.start.passes
        self.loads_of[pair] = 0
        self.pending = [load for load in self.pending if load[1] != pair]
        if self.selected is None or self.selected == pair:
            self.selected = pair
            self.g[pair] = 0.0
            self.square[pair] = 0.0
            self.count = 0
            self.open_at = max(self.symbol + self.start.prime, self.read_until)

    def _next_owing(self, after):
        for step in range(1, NUM_PAIRS + 1):
            pair = (after + step) % NUM_PAIRS
            if self.owed[pair] > 0:
                return pair
        return None

    def push(self, u, s):
        """One symbol: FFE input u and decision sign s of every pair. Returns the loads due, (pair, ffe, dfe)."""
        self.line = np.concatenate([u[:, None], self.line[:, :-1]], axis=1)
        self.signs = np.concatenate([s[:, None], self.signs[:, :-1]], axis=1)
        self.symbol += 1
        if self.start.serial:
            if self.selected is not None and self.symbol > self.open_at:
                self._identify()
        elif self.windows_done < self.windows and self.symbol > self.open_at:
            self._identify()
        due = [load for load in self.pending if load[0] <= self.symbol]
        self.pending = [load for load in self.pending if load[0] > self.symbol]
        self.loads_done += len(due) if self.start.serial else min(len(due), 1)
        self.load_symbols += [self.symbol] * len(due)
        self.load_pairs += [pair for _, pair, _, _ in due]
        for _, pair, _, _ in due:
            self.loads_of[pair] += 1
        return [(pair, ffe, dfe) for _, pair, ffe, dfe in due]

    def _identify(self):
        pairs = [self.selected] if self.start.serial else list(range(NUM_PAIRS))
        # residual of output n - pre_lags, whose later decisions are now known
        e = self.line[pairs, -1] - np.einsum("pl,pl->p", self.g[pairs], self.signs[pairs])
        if self.count >= self.start.window // 2:
            self.square[pairs] += e * e
        self.g[pairs] += 2.0**-self.start.id_shift * e[:, None] * self.signs[pairs]
        self.count += 1
        if self.count < self.start.window:
            return
        noise = self.square / (self.start.window - self.start.window // 2)
        for p in pairs:
            pin = pinned_main(self.pin_sign[p]) if self.pinned[p] else None
            ffe, dfe = solve_start(self.g[p], noise[p], self.lags, self.start.iterations, pin, self.main)
            cycles = self.start.solve_cycles + (self.start.pin_cycles if self.pinned[p] else 0)
            solve_symbols = -(-cycles // self.cycles_per_symbol)
            begin = max(self.symbol, self.solver_free) if self.start.serial else self.symbol
            self.solver_free = begin + solve_symbols
            if self.start.serial:
                read_symbols = -(-self.start.read_cycles // self.cycles_per_symbol)
                self.read_until = begin + read_symbols
                self.open_at = begin + max(read_symbols, self.start.prime)
            self.pending.append((self.solver_free if self.start.serial else self.symbol, p, ffe, dfe))
        self.g[pairs] = 0.0
        self.square[pairs] = 0.0
        self.count = 0
        self.windows_done += 1
        if self.start.serial:
            self.owed[self.selected] -= 1
            self.selected = self._next_owing(self.selected)


def wrap16(value):
    return np.mod(np.asarray(value) + 16.0, 32.0) - 16.0


def slice_pam16(value):
    """Nearest odd level of a wrapped value."""
    code = np.clip(np.floor((np.asarray(value) + 16.0) / 2.0), 0, 15)
    return 2.0 * code - 15.0


def slice_pam2(value):
    return np.where(np.asarray(value) >= 0, TRAIN_LEVEL, -TRAIN_LEVEL)


class Equalizer:
    """FFE on the AGC output of every pair, with its training DFE.

    The FFE output is y(n) = 4 sum c_k x(n-k) and decides the symbol whose main
    sample is x(n - main). In training the DFE subtracts the post-cursor ISI of
    the PAM2 decisions. In data the output is wrapped and sliced to PAM16. Both
    LMS loops are decimated: in phase g = n mod 8 the FFE updates taps 4g to
    4g+3 and the DFE taps b_(3g+1) to b_(3g+3).

    With lock_enable set (EQ) a detector closes a window every LOCK_WINDOW
    decisions. At a window end with the short-term MSE under LOCK_MSE_MAX, a
    pair whose mean of y a / 9 is under LOCK_CORR_MIN restarts, and otherwise a
    pair is turned when its largest FFE tap of the sign opposite to expected_sign
    exceeds its largest tap of the expected sign by more than a quarter.
    A pair whose short-term MSE is at or above UNTRAINED_MSE_MIN at
    UNTRAINED_WINDOWS window ends in a row, counted from the entry to EQ and
    from its last restart, restarts whatever its mean. Each action owes the
    start every pass again.
    """

    def __init__(self, adaptation=SPECIFIED, ffe_limit=FFE_LIMIT):
        if FFE_TAPS % adaptation.phases or DFE_TAPS % adaptation.phases:
            raise ValueError(f"{adaptation.phases} LMS phases do not divide the taps")
        self.adaptation = adaptation
        self.main = adaptation.main
        self.ffe_per_phase = FFE_TAPS // adaptation.phases
        self.dfe_per_phase = DFE_TAPS // adaptation.phases
        self.ffe_limit = ffe_limit
        self.formats = adaptation.formats
        # accumulator ranges, the top code excluded where the accumulator is fixed point
        self.ffe_top = ffe_limit - (2.0**-FFE_ACC_FRAC if self.formats.taps else 0.0)
        self.dfe_top = DFE_LIMIT - (2.0**-DFE_ACC_FRAC if self.formats.dfe else 0.0)
        self.history = np.zeros((NUM_PAIRS, FFE_TAPS - 1))  # oldest first
        self.count = 0
        self.mu_ffe = 0.0
        self.mu_dfe = 0.0
        # steps of a pair whose last start has loaded, or None to keep the gears
        self.mu_ffe_started = None
        self.mu_dfe_started = None
        self.adapt_ffe = False
        self.adapt_dfe = False
        self.pinned = np.zeros(NUM_PAIRS, dtype=bool)  # main tap held at +-1.0
        # MSE jump freeze of the sequencer note, off unless (ratio, floor, EQ exit level) is set
        self.jump_levels = None
        self.hold_blocks = 8
        self.frozen = np.zeros(NUM_PAIRS, dtype=bool)
        self.jumped = np.zeros(NUM_PAIRS, dtype=bool)
        self.armed = np.ones(NUM_PAIRS, dtype=bool)
        self.hold = np.zeros(NUM_PAIRS, dtype=int)
        self.frozen_symbols = np.zeros(NUM_PAIRS, dtype=int)
        self.held = False  # every pair frozen, as during a capture
        self.start_unit = None if adaptation.start is None else StartUnit(adaptation.start)
        self.start_enable = False
        # detector of pairs that do not follow the partner, run in EQ
        self.lock_enable = False
        self.expected_sign = np.full(NUM_PAIRS, POLARITY_NORMAL)
        self.lock_events = []  # (symbol of the detector, pair, "restart" or "turn", mean of y a / 9)
        self.lock_reset()
        self.restart()

    def lock_reset(self):
        """Entry to EQ: the first detector window starts."""
        self.lock_count = 0
        self.lock_symbol = 0
        self.lock_sum = np.zeros(NUM_PAIRS)
        self.lock_positive = np.zeros(NUM_PAIRS)  # largest magnitude of each sign over the window
        self.lock_negative = np.zeros(NUM_PAIRS)
        self.lock_untrained = np.zeros(NUM_PAIRS, dtype=int)  # window ends in a row at UNTRAINED_MSE_MIN
        self.lock_means = []  # window means of y a / 9, one array per window

    def main_start(self):
        """Main tap after a restart: 1.0, or the pin with its sign on a pinned pair."""
        return np.where(self.pinned, pinned_main(self.expected_sign), 1.0)

    def restart(self):
        """Reset or pipeline restart: unit impulse, zero DFE, MSE from zero."""
        self.ffe = np.zeros((NUM_PAIRS, FFE_TAPS))
        self.ffe[:, self.main] = self.main_start()
        self.dfe = np.zeros((NUM_PAIRS, DFE_TAPS))
        self.past = np.zeros((NUM_PAIRS, DFE_TAPS))  # a(n-1) first
        self.ffe_pending = np.zeros((self.adaptation.ffe_delay, NUM_PAIRS, FFE_TAPS))
        self.dfe_pending = np.zeros((self.adaptation.dfe_delay, NUM_PAIRS, DFE_TAPS))
        self.mse = np.zeros(NUM_PAIRS)
        self.mse_lt = np.zeros(NUM_PAIRS)
        self.frozen = np.zeros(NUM_PAIRS, dtype=bool)
        self.hold = np.zeros(NUM_PAIRS, dtype=int)
        if self.start_unit is not None:
            self.start_unit.reset()

    def restart_untrained(self):
        """A slave's entry to AGC: a pinned pair and a pair whose short-term MSE is under
        UNTRAINED_MSE_MIN keep the taps of LISTEN, the others restart. Every MSE starts from zero."""
        keep = self.pinned | (self.mse < UNTRAINED_MSE_MIN)
        kept = (self.ffe.copy(), self.dfe.copy(), self.past.copy(), self.ffe_pending.copy(), self.dfe_pending.copy())
        self.restart()
        self.ffe[keep], self.dfe[keep], self.past[keep] = kept[0][keep], kept[1][keep], kept[2][keep]
        self.ffe_pending[:, keep] = kept[3][:, keep]
        self.dfe_pending[:, keep] = kept[4][:, keep]
        return keep

    def _started_step(self, mu, started):
        if started is None or self.start_unit is None:
            return np.full(NUM_PAIRS, mu)
        return np.where(self.start_unit.final, started, mu)

    @property
    def start_done(self):
        """No start is specified, or every pass of it has loaded its taps."""
        return self.start_unit is None or self.start_unit.done

    def _lock_step(self, y, decision):
        """One decision of the detector windows, and the action at a window end."""
        y_code = floor_to(y, LOCK_Y_FRAC)
        self.lock_sum += y_code * np.sign(decision)
        index = self.lock_count % FFE_TAPS
        taps = floor_to(self.ffe[:, index], FFE_PORT_FRAC) if self.formats.taps else self.ffe[:, index]
        self.lock_positive = np.maximum(self.lock_positive, np.where(taps > 0, taps, 0.0))
        self.lock_negative = np.maximum(self.lock_negative, np.where(taps < 0, -taps, 0.0))
        self.lock_count += 1
        self.lock_symbol += 1
        if self.lock_count < LOCK_WINDOW:
            return
        mean = floor_to(self.lock_sum / LOCK_WINDOW, LOCK_Y_FRAC)
        self.lock_means.append(mean)
        acting = self.mse < LOCK_MSE_MAX
        untrained = self.mse >= UNTRAINED_MSE_MIN
        for p in range(NUM_PAIRS):
            if untrained[p] and self.lock_untrained[p] == UNTRAINED_WINDOWS - 1:
                self.lock_events.append((self.lock_symbol, p, "restart", float(mean[p])))
                self.lock_untrained[p] = 0
                self._restart_pair(p)
                continue
            self.lock_untrained[p] = self.lock_untrained[p] + 1 if untrained[p] else 0
            if not acting[p]:
                continue
            if mean[p] < LOCK_CORR_MIN:
                self.lock_events.append((self.lock_symbol, p, "restart", float(mean[p])))
                self._restart_pair(p)
            elif not self.pinned[p] and self._wrong_sign(p):
                self.lock_events.append((self.lock_symbol, p, "turn", float(mean[p])))
                self._turn_pair(p)
        self.lock_count = 0
        self.lock_sum[:] = 0.0
        self.lock_positive[:] = 0.0
        self.lock_negative[:] = 0.0

    def _wrong_sign(self, pair):
        """The largest tap of the unexpected sign leads that of the expected sign by more than a quarter."""
        if self.expected_sign[pair] < 0:
            right, wrong = self.lock_negative[pair], self.lock_positive[pair]
        else:
            right, wrong = self.lock_positive[pair], self.lock_negative[pair]
        quarter = floor_to(right / 4, FFE_PORT_FRAC) if self.formats.taps else right / 4
        return wrong > right + quarter

    def _restart_pair(self, pair):
        """Unit impulse and zero DFE, with the LMS updates in flight dropped, and every pass owed again."""
        self.ffe[pair] = 0.0
        self.ffe[pair, self.main] = self.main_start()[pair]
        self.dfe[pair] = 0.0
        self.ffe_pending[:, pair] = 0.0
        self.dfe_pending[:, pair] = 0.0
        if self.start_unit is not None:
            self.start_unit.restart(pair)

    def _turn_pair(self, pair):
        """FFE negated through the load port, saturating at the top code. The DFE keeps its taps."""
        if self.formats.taps:
            top = self.ffe_limit - 2.0**-FFE_PORT_FRAC
            self.ffe[pair] = np.clip(-floor_to(self.ffe[pair], FFE_PORT_FRAC), -self.ffe_limit, top)
        else:
            self.ffe[pair] = np.clip(-self.ffe[pair], -self.ffe_limit, self.ffe_top)
        self.ffe_pending[:, pair] = 0.0
        self.dfe_pending[:, pair] = 0.0
        if self.start_unit is not None:
            self.start_unit.restart(pair)

    def load_ffe(self, taps):
        self.ffe = np.array(taps, dtype=float)
        self.ffe_pending[:] = 0.0

    def _load_start(self, pair, ffe, dfe):
        """A least-squares load, rounded into the tap formats, with the LMS updates in flight dropped."""
        if self.formats.start:
            ffe = round_to(ffe, FFE_PORT_FRAC)
            dfe = round_to(dfe, DFE_PORT_FRAC)
        self.ffe[pair] = np.clip(ffe, -self.ffe_limit, self.ffe_top)
        self.dfe[pair] = np.clip(dfe, -DFE_LIMIT, self.dfe_top)
        self.ffe_pending[:, pair] = 0.0
        self.dfe_pending[:, pair] = 0.0

    def filter_taps(self):
        """FFE taps as the filter uses them."""
        return floor_to(self.ffe, FFE_FILTER_FRAC) if self.formats.taps else self.ffe

    def dfe_taps(self):
        """DFE taps as the filter uses them and dfe_taps_o shows them."""
        return floor_to(self.dfe, DFE_PORT_FRAC) if self.formats.dfe else self.dfe

    def _ffe_step(self, mu, err, samples):
        """Decimated FFE LMS step of the taps whose samples are given."""
        if not self.formats.lms:
            return -mu[:, None] * err[:, None] * samples
        shift = np.rint(-np.log2(mu)).astype(int)
        err_code = np.clip(np.floor(err * 2.0**ERR_LMS_FRAC), -(2 << ERR_LMS_FRAC), (2 << ERR_LMS_FRAC) - 1)
        sample_code = np.floor(samples * 2.0**LMS_SAMPLE_FRAC)
        product = err_code[:, None] * sample_code
        scale = 2.0 ** (FFE_ACC_FRAC - ERR_LMS_FRAC - LMS_SAMPLE_FRAC - shift)
        return -np.floor(product * scale[:, None]) * 2.0**-FFE_ACC_FRAC

    def _dfe_step(self, mu, err, signs):
        if not self.formats.lms:
            return mu[:, None] * err[:, None] * signs
        shift = np.rint(-np.log2(mu)).astype(int)
        err_code = np.floor(err * 2.0**OUT_FRAC)
        scale = 2.0 ** (DFE_ACC_FRAC - OUT_FRAC - shift)
        return np.floor(err_code[:, None] * signs * scale[:, None]) * 2.0**-DFE_ACC_FRAC

    def block(self, samples, data_mode, reference=None):
        """Equalizes (4, n) samples symbol by symbol. Returns soft, decisions, errors.

        A reference level, where given and not NaN, replaces the PAM2 decision
        in training.
        """
        count = samples.shape[1]
        xbuf = np.concatenate([self.history, samples], axis=1)
        data_mode = np.asarray(data_mode, dtype=bool)
        if reference is None:
            reference = np.full((NUM_PAIRS, count), np.nan)
        aided = ~np.isnan(reference)
        soft = np.zeros((NUM_PAIRS, count))
        dec = np.zeros((NUM_PAIRS, count))
        err = np.zeros((NUM_PAIRS, count))
        free_main = ~self.pinned
        triggered = np.zeros(NUM_PAIRS, dtype=bool)
        square_sum = np.zeros(NUM_PAIRS)
        alpha = 2.0**-MSE_SHIFT
        alpha_lt = 2.0**-MSE_LT_SHIFT

        fmt = self.formats
        for n in range(count):
            running = ~self.frozen & (not self.held)
            # delayed lms updates land
            slot_f = self.count % self.adaptation.ffe_delay
            slot_d = self.count % self.adaptation.dfe_delay
            self.ffe += self.ffe_pending[slot_f]
            np.clip(self.ffe, -self.ffe_limit, self.ffe_top, out=self.ffe)
            self.ffe_pending[slot_f] = 0.0
            self.dfe += self.dfe_pending[slot_d]
            np.clip(self.dfe, -DFE_LIMIT, self.dfe_top, out=self.dfe)
            self.dfe_pending[slot_d] = 0.0

            window = xbuf[:, n : n + FFE_TAPS][:, ::-1]  # x(n-k)
            line = floor_to(window, LINE_FRAC) if fmt.input else window
            if fmt.sums:
                products = self.filter_taps() * line
                y = FFE_GAIN * floor_to(products[:, 0::2] + products[:, 1::2], FFE_PAIR_FRAC).sum(axis=1)
            else:
                y = FFE_GAIN * np.einsum("ij,ij->i", self.filter_taps(), line)
            if fmt.output:
                y = round_to(y, OUT_FRAC)
            y = np.clip(y, -OUT_LIMIT, OUT_LIMIT - (2.0**-OUT_FRAC if fmt.output else 0.0))
            mode = data_mode[:, n]

            # slicers
            z = y - np.einsum("ij,ij->i", self.dfe_taps(), self.past)
            z = np.clip(z, -OUT_LIMIT, OUT_LIMIT - (2.0**-OUT_FRAC if fmt.output else 0.0))
            wrapped = wrap16(y)
            pam2 = np.where(aided[:, n], reference[:, n], slice_pam2(z))
            w_n = np.where(mode, wrapped, wrap16(z))
            s_n = wrap16(round_to(w_n, SOFT_FRAC)) if fmt.soft else w_n
            d_n = np.where(mode, slice_pam16(wrapped), pam2)
            e_n = np.where(mode, wrapped, z) - d_n
            if fmt.output:
                e_n = np.clip(e_n, -ERR_LIMIT, ERR_LIMIT - 2.0**-OUT_FRAC)  # slicer_err_o, s4.11

            # decimated lms
            phase = self.count % self.adaptation.phases
            if self.adapt_ffe:
                first = self.ffe_per_phase * phase
                taps = slice(first, first + self.ffe_per_phase)
                clip = self.adaptation.err_clip
                mu = self._started_step(self.mu_ffe, self.mu_ffe_started)
                lms_err = np.clip(e_n, -clip, clip) * running
                step = self._ffe_step(mu, lms_err, window[:, taps])
                if first <= self.main < first + self.ffe_per_phase:
                    step[:, self.main - first] *= free_main
                self.ffe_pending[slot_f][:, taps] = step
            if self.adapt_dfe:
                first = self.dfe_per_phase * phase
                taps = slice(first, first + self.dfe_per_phase)
                mu = self._started_step(self.mu_dfe, self.mu_dfe_started)
                step = self._dfe_step(mu, e_n * ~mode * running, np.sign(self.past[:, taps]))
                self.dfe_pending[slot_d][:, taps] = step
            self.count += 1

            self.past = np.concatenate([d_n[:, None], self.past[:, :-1]], axis=1)
            soft[:, n], dec[:, n], err[:, n] = s_n, d_n, e_n

            # least-squares start; a pinned pair is solved around its main tap and keeps it
            if self.start_enable and self.start_unit is not None:
                self.start_unit.pinned = self.pinned.copy()
                self.start_unit.pin_sign = self.expected_sign.copy()
                self.start_unit.main = self.main
                start_x = window[:, 0]
                if fmt.input:
                    start_x = np.clip(start_x, -START_LIMIT, START_LIMIT - 2.0**-EQ_FRAC)
                for p, ffe, dfe in self.start_unit.push(FFE_GAIN * start_x, np.sign(d_n)):
                    if self.pinned[p]:
                        ffe = ffe.copy()
                        ffe[self.main] = self.ffe[p, self.main]
                    self._load_start(p, ffe, dfe)

            # short- and long-term MSE of the clipped error, the long-term one
            # held while the pair is frozen
            square = np.minimum(e_n**2, 1.0)
            square_sum += square
            self.mse += (square - self.mse) * alpha
            self.mse_lt = np.where(running, self.mse_lt + (square - self.mse_lt) * alpha_lt, self.mse_lt)
            self.frozen_symbols += self.frozen

            # the detector acts on the MSE that includes the window's last decision
            if self.lock_enable:
                self._lock_step(y, np.where(mode, 0.0, pam2))

        self.history = xbuf[:, -(FFE_TAPS - 1) :].copy()

        # jump of the block's mean square error over its level, and the thaw
        above_exit = np.zeros(NUM_PAIRS, dtype=bool)
        jump = np.zeros(NUM_PAIRS, dtype=bool)
        if self.jump_levels is None or count == 0:
            self.jumped[:] = False
            self.armed[:] = True
        else:
            ratio, floor, exit_level = self.jump_levels
            block_mse = square_sum / count
            above = block_mse > np.maximum(ratio * self.mse_lt, floor)
            jump = above & (self.armed | (block_mse >= exit_level))
            triggered |= jump
            above_exit = self.mse >= exit_level

        # a pair stays frozen until hold_blocks block ends pass without a jump, and a jumped
        # pair also while its MSE is at or above the EQ exit level
        self.hold = np.where(triggered, self.hold_blocks, np.maximum(self.hold - 1, 0))
        self.jumped = (self.jumped | jump) & ((self.hold > 0) | above_exit)
        self.frozen = (self.hold > 0) | (self.jumped & above_exit)

        # armed again after the thaw, once the long-term MSE has caught up with the short-term one
        if self.jump_levels is not None and count != 0:
            self.armed = np.where(jump, False, self.armed | (~self.jumped & (self.mse_lt >= self.mse)))
        return soft, dec, err

    def idle(self, samples):
        """Fills the delay line without output while the equalizer is unused."""
        self.history = np.concatenate([self.history, samples], axis=1)[:, -(FFE_TAPS - 1) :]
        self.count += samples.shape[1]

    def exported_taps(self):
        """DFE taps in symbol units, the partner's precoder coefficients."""
        return self.dfe_taps().copy()


def snr_db(err, power=PAM16_POWER):
    return 10 * np.log10(power / np.mean(np.asarray(err) ** 2, axis=-1))
