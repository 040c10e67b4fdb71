"""Cable plant of the model's own runs, read from the generated channel files."""

import json
import pathlib

import numpy as np

NUM_PAIRS = 4
ADC_W = 12
CHANNEL_DIR = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "channels"


class Channel:
    """Responses in ADC LSB per DAC LSB at the symbol rate, as the bench uses them."""

    def __init__(self, name, rate, directory=CHANNEL_DIR):
        stem = pathlib.Path(directory) / f"{name}_{rate}"
        with open(f"{stem}.json") as fh:
            self.meta = json.load(fh)
        m = self.meta
        load = lambda kind: np.loadtxt(f"{stem}_{kind}.txt", comments="#")
        self.il = load("il").reshape(NUM_PAIRS, m["il_taps"])
        self.echo = load("echo").reshape(NUM_PAIRS, m["echo_taps"])
        self.next = load("next").reshape(NUM_PAIRS, NUM_PAIRS - 1, m["next_taps"])
        self.delay = list(m["delay_symbols"])
        self.noise_rms = m["noise_rms_lsb"]
        self.name = name
        self.rate = rate

    def crosstalk(self, local_dac):
        """Echo and NEXT component of the ADC samples (before noise and rounding)."""
        n = local_dac.shape[1]
        out = np.zeros((NUM_PAIRS, n))
        for rx in range(NUM_PAIRS):
            out[rx] = np.convolve(local_dac[rx], self.echo[rx])[:n]
            sources = [s for s in range(NUM_PAIRS) if s != rx]
            for idx, src in enumerate(sources):
                out[rx] += np.convolve(local_dac[src], self.next[rx, idx])[:n]
        return out

    def through(self, partner_dac):
        n = partner_dac.shape[1]
        out = np.zeros((NUM_PAIRS, n))
        for p in range(NUM_PAIRS):
            full = np.convolve(partner_dac[p], self.il[p])[:n]
            out[p, self.delay[p] :] = full[: n - self.delay[p]]
        return out

    def noise(self, seed, length):
        return np.random.default_rng(seed).normal(0, self.noise_rms, (NUM_PAIRS, length))

    def adc(self, local_dac, partner_dac, noise=None):
        """ADC codes and the echo and NEXT component of each sample."""
        xtalk = self.crosstalk(local_dac)
        analog = xtalk + self.through(partner_dac)
        if noise is not None:
            analog = analog + noise[:, : analog.shape[1]]
        limit = 1 << (ADC_W - 1)
        codes = np.clip(np.floor(analog + 0.5), -limit, limit - 1).astype(np.int64)
        return codes, xtalk
