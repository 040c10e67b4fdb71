"""Double-precision partitioned overlap-save echo and NEXT canceller."""

from collections import deque

import numpy as np

BLOCK = 64
BINS = BLOCK + 1
NUM_PAIRS = 4

ECHO_PARTS = 8
NEXT_BASE = 8

# Gradient lane pairs of partitions, the first served in even blocks
LANE_PAIRS = [(0, 8), (1, 9), (2, 10), (3, 11), (4, 12), (5, 13), (6, 7)]

# The constraint result is merged five sweeps after its launch at 5G and three at 2.5G.
RATE_PARAMS = {
    "5g": {"echo_parts": 8, "next_per_src": 2, "update_delay": 5, "constraint_latency": 5},
    "2g5": {"echo_parts": 4, "next_per_src": 1, "update_delay": 4, "constraint_latency": 3},
}
POWER_FLOOR = 4096 * 1024  # DAC LSB^2, added to the total power per bin


def next_sources(rx):
    return [s for s in range(NUM_PAIRS) if s != rx]


def partition_map(rx):
    """(tx pair, block delay) of each of the 14 partitions of receive pair rx."""
    parts = [(rx, d) for d in range(ECHO_PARTS)]
    for src in next_sources(rx):
        parts += [(src, 0), (src, 1)]
    return parts


def is_echo(part):
    return part < NEXT_BASE


class SpectralCanceller:
    """Echo and NEXT cancellers of all four receive pairs.

    Per block, estimate() runs the sweep and push_error() hands in the error
    block of an earlier sweep, at the latest before the sweep D blocks later.
    """

    def __init__(
        self,
        rate="5g",
        echo_parts=None,
        update_delay=None,
        constraint_latency=None,
        power_shift=3,
        lane_schedule=True,
    ):
        par = RATE_PARAMS[rate]
        self.echo_parts = par["echo_parts"] if echo_parts is None else echo_parts
        self.next_per_src = par["next_per_src"]
        self.delay = par["update_delay"] if update_delay is None else update_delay
        self.constraint_latency = par["constraint_latency"] if constraint_latency is None else constraint_latency
        self.power_shift = power_shift
        self.lane_schedule = lane_schedule

        self.active = np.zeros((NUM_PAIRS, 14), dtype=bool)
        self.active[:, : self.echo_parts] = True
        for d in range(self.next_per_src):
            self.active[:, NEXT_BASE + d :: 2] = True
        self.parts = [partition_map(rx) for rx in range(NUM_PAIRS)]
        self.order = [(rx, p) for rx in range(NUM_PAIRS) for p in range(14) if self.active[rx, p]]

        self.source = np.array([[tx for tx, _ in row] for row in self.parts])
        self.lag = np.array([[d for _, d in row] for row in self.parts])
        self.echo_mask = np.zeros((NUM_PAIRS, 14), dtype=bool)
        self.echo_mask[:, :NEXT_BASE] = True

        self.coef = np.zeros((NUM_PAIRS, 14, BINS), dtype=complex)
        self.fdl = np.zeros((NUM_PAIRS, ECHO_PARTS + self.delay + 1, BINS), dtype=complex)
        self.last_tx = np.zeros((NUM_PAIRS, BLOCK))
        self.power = np.zeros((NUM_PAIRS, BINS))
        self.power_valid = np.zeros(NUM_PAIRS, dtype=bool)
        self.errors = {}
        self.block = 0
        self.rr_index = 0
        self.in_flight = deque()  # (merge block, rx, part, correction spectrum)
        self.mu_echo = 0.0
        self.mu_next = 0.0
        self.adapt_echo = False
        self.adapt_next = False
        self.frozen_rx = np.zeros(NUM_PAIRS, dtype=bool)  # receive pairs frozen by the sequencer

    # TIME-DOMAIN VIEW
    def taps(self, rx, part):
        """The 64 time-domain taps that partition holds, with the 64-tap tail it leaks."""
        return np.fft.irfft(self.coef[rx, part], 2 * BLOCK)

    def set_taps(self, rx, part, taps):
        padded = np.zeros(2 * BLOCK)
        padded[: len(taps)] = taps
        self.coef[rx, part] = np.fft.rfft(padded)

    def equivalent_taps(self, rx, src):
        """Time-domain response of receive pair rx to tx pair src."""
        span = (self.echo_parts if src == rx else self.next_per_src) * BLOCK
        out = np.zeros(span)
        for part, (tx, delay) in enumerate(self.parts[rx]):
            if tx == src and self.active[rx, part]:
                out[delay * BLOCK : (delay + 1) * BLOCK] = self.taps(rx, part)[:BLOCK]
        return out

    # BLOCK PROCESSING
    def estimate(self, tx_block):
        """Sweep of one block: the estimate aligned with tx_block, then the update.

        The estimate uses the coefficients read before this sweep's write,
        which carries the gradient of the error block D blocks earlier.
        """
        tx_block = np.asarray(tx_block, dtype=float)
        self.fdl = np.roll(self.fdl, 1, axis=1)
        self.fdl[:, 0] = np.fft.rfft(np.concatenate([self.last_tx, tx_block], axis=1), axis=1)
        self.last_tx = tx_block.copy()

        spectra = self.fdl[self.source, self.lag] * self.active[:, :, None]
        out = np.fft.irfft(np.sum(self.coef * spectra, axis=1), 2 * BLOCK, axis=1)[:, BLOCK:]

        # constraint merge and launch, then the gradient of block n - D
        idle = self._constrain()
        scaled = self.errors.pop(self.block - self.delay, None)
        if scaled is not None:
            self._update(scaled, idle)

        # power, one tx pair per block, the first refresh loads directly
        q = self.block % NUM_PAIRS
        inst = np.abs(self.fdl[q, 0]) ** 2
        if self.power_valid[q]:
            self.power[q] += (inst - self.power[q]) / (1 << self.power_shift)
        else:
            self.power[q] = inst
            self.power_valid[q] = True
        self.block += 1
        return out

    def normalizer(self):
        return 1.0 / (np.sum(self.power[self.power_valid], axis=0) + POWER_FLOOR)

    def push_error(self, block, err_block):
        """Error samples of every pair for a block already estimated."""
        err = np.asarray(err_block, dtype=float)
        spec = np.fft.rfft(np.concatenate([np.zeros((NUM_PAIRS, BLOCK)), err], axis=1), axis=1)
        self.errors[block] = spec * self.normalizer()
        for old in [b for b in self.errors if b < self.block - self.delay]:
            del self.errors[old]

    def adapting(self):
        """Partitions whose gradient is applied in this block."""
        wanted = self.active & np.where(self.echo_mask, self.adapt_echo, self.adapt_next)
        if not self.lane_schedule:
            return wanted
        out = wanted.copy()
        even = self.block % 2 == 0
        for first, second in LANE_PAIRS:
            shared = wanted[:, first] & wanted[:, second]
            out[shared, first] = even
            out[shared, second] = not even
        return out

    def _update(self, scaled_err, idle):
        mask = self.adapting() & ~idle & ~self.frozen_rx[:, None]
        for _, rx, part, _ in self.in_flight:
            mask[rx, part] = False
        mu = np.where(self.echo_mask, self.mu_echo, self.mu_next) * mask
        ref = self.fdl[self.source, self.lag + self.delay]
        self.coef += mu[:, :, None] * np.conj(ref) * scaled_err[:, None, :]

    def _constrain(self):
        """Merges the corrections that are due and launches the next partition.

        Returns the partitions that take no gradient in this sweep: the merged
        ones and their lane partners, and the one just launched.
        """
        idle = np.zeros((NUM_PAIRS, 14), dtype=bool)
        while self.in_flight and self.in_flight[0][0] <= self.block:
            _, rx, part, correction = self.in_flight.popleft()
            self.coef[rx, part] -= correction
            idle[rx, part] = True
            for first, second in LANE_PAIRS:
                if part in (first, second):
                    idle[rx, second if part == first else first] = True

        wanted = (self.active & np.where(self.echo_mask, self.adapt_echo, self.adapt_next)).ravel()
        if not wanted.any():
            return idle
        lanes = wanted.size
        candidate = next(i % lanes for i in range(self.rr_index, self.rr_index + lanes) if wanted[i % lanes])
        rx, part = divmod(candidate, 14)
        if any(r == rx and p == part for _, r, p, _ in self.in_flight):
            return idle
        self.rr_index = candidate + 1
        taps = np.fft.irfft(self.coef[rx, part], 2 * BLOCK)
        taps[:BLOCK] = 0
        correction = np.fft.rfft(taps)
        idle[rx, part] = True
        if self.constraint_latency == 0:
            self.coef[rx, part] -= correction
        else:
            self.in_flight.append((self.block + self.constraint_latency, rx, part, correction))
        return idle


def linear_reference(tx, taps):
    """Direct time-domain convolution, the reference for the overlap-save output."""
    return np.convolve(tx, taps)[: len(tx)]
