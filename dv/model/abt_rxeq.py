"""Double-precision receive equalizer: FFE, training DFE, modulo and slicers."""

import numpy as np

NUM_PAIRS = 4
FFE_TAPS = 32
DFE_TAPS = 24
TRAIN_LEVEL = 9.0  # PAM2 training levels are -9 and +9
FFE_LIMIT = 2.0  # s1.14 taps
DFE_LIMIT = 8.0  # s3.10 taps
PAM16_POWER = 85.0  # mean square of the levels -15..15


def wrap16(value):
    return np.mod(np.asarray(value) + 16.0, 32.0) - 16.0


def slice_pam16(value):
    """Nearest odd level of a wrapped value."""
    code = np.clip(np.floor((np.asarray(value) + 16.0) / 2.0), 0, 15)
    return 2.0 * code - 15.0


def slice_pam2(value):
    return np.where(np.asarray(value) >= 0, TRAIN_LEVEL, -TRAIN_LEVEL)


class Equalizer:
    """FFE on the cancelled signal of every pair, with its training DFE.

    The FFE starts as a unit impulse at tap main, and its output at symbol n
    decides the symbol whose main sample is n - main. In training the DFE
    subtracts the post-cursor ISI of the PAM2 decisions. In data the output is
    wrapped and sliced to PAM16. Both LMS loops are decimated: in phase
    g = n mod 8 the FFE updates taps 4g to 4g+3 and the DFE taps b_(3g+1) to
    b_(3g+3). Errors are soft value minus decision.
    """

    def __init__(self, main=6, ffe_limit=FFE_LIMIT):
        self.main = main
        self.ffe_limit = ffe_limit
        self.ffe = np.zeros((NUM_PAIRS, FFE_TAPS))
        self.ffe[:, main] = 1.0
        self.dfe = np.zeros((NUM_PAIRS, DFE_TAPS))
        self.line = np.zeros((NUM_PAIRS, FFE_TAPS))
        self.past = np.zeros((NUM_PAIRS, DFE_TAPS))  # decisions, newest first
        self.count = 0
        self.mse = np.zeros(NUM_PAIRS)
        self.mse_lt = np.zeros(NUM_PAIRS)
        self.mu_ffe = 0.0
        self.mu_dfe = 0.0
        self.adapt_ffe = False
        self.adapt_dfe = False

    def block(self, samples, data_mode, reference=None):
        """Equalizes (4, n) samples symbol by symbol. Returns soft, decisions, errors.

        A reference level, where given and not NaN, replaces the PAM2 decision
        in training.
        """
        count = samples.shape[1]
        xbuf = np.concatenate([self.line[:, ::-1], samples], axis=1)
        dbuf = np.concatenate([self.past[:, ::-1], np.zeros((NUM_PAIRS, count))], axis=1)
        ffe = self.ffe[:, ::-1]  # views, oldest sample first
        dfe = self.dfe[:, ::-1]
        data_mode = np.asarray(data_mode, dtype=bool)
        if reference is None:
            reference = np.full((NUM_PAIRS, count), np.nan)
        aided = ~np.isnan(reference)
        soft = np.zeros((NUM_PAIRS, count))
        dec = np.zeros((NUM_PAIRS, count))
        err = np.zeros((NUM_PAIRS, count))
        train_dfe = ~data_mode & self.adapt_dfe

        for n in range(count):
            window = xbuf[:, n + 1 : n + 1 + FFE_TAPS]
            past = dbuf[:, n : n + DFE_TAPS]
            y = np.einsum("ij,ij->i", ffe, window)
            mode = data_mode[:, n]

            # slicers
            fed_back = y - np.einsum("ij,ij->i", dfe, past)
            wrapped = wrap16(y)
            pam16 = slice_pam16(wrapped)
            pam2 = np.where(aided[:, n], reference[:, n], slice_pam2(fed_back))
            s_n = np.where(mode, wrapped, fed_back)
            d_n = np.where(mode, pam16, pam2)
            e_n = s_n - d_n

            # decimated lms
            phase = self.count % 8
            if self.adapt_ffe:
                ffe_taps = slice(FFE_TAPS - 4 * phase - 4, FFE_TAPS - 4 * phase)
                clipped = np.clip(e_n, -2.0, 2.0)
                ffe[:, ffe_taps] -= self.mu_ffe * clipped[:, None] * window[:, ffe_taps]
                np.clip(ffe, -self.ffe_limit, self.ffe_limit, out=ffe)
            if self.adapt_dfe:
                dfe_taps = slice(DFE_TAPS - 3 * phase - 3, DFE_TAPS - 3 * phase)
                step = self.mu_dfe * e_n * train_dfe[:, n]
                dfe[:, dfe_taps] += step[:, None] * np.sign(past[:, dfe_taps])
                np.clip(dfe, -DFE_LIMIT, DFE_LIMIT, out=dfe)
            self.count += 1

            dbuf[:, n + DFE_TAPS] = d_n
            soft[:, n], dec[:, n], err[:, n] = s_n, d_n, e_n

        self.line = xbuf[:, -FFE_TAPS:][:, ::-1].copy()
        self.past = dbuf[:, -DFE_TAPS:][:, ::-1].copy()

        # short- and long-term mse of the clipped error
        square = np.minimum(err**2, 1.0)
        for name, shift in (("mse", 7), ("mse_lt", 13)):
            alpha = 2.0**-shift
            weights = alpha * (1 - alpha) ** np.arange(count - 1, -1, -1)
            setattr(self, name, (1 - alpha) ** count * getattr(self, name) + square @ weights)
        return soft, dec, err

    def idle(self, samples):
        """Fills the delay line without output while the equalizer is unused."""
        self.line = np.array(samples[:, ::-1][:, :FFE_TAPS], dtype=float)
        self.count += samples.shape[1]

    def exported_taps(self):
        """DFE taps in symbol units, the partner's precoder coefficients."""
        return self.dfe.copy()


def snr_db(err, power=PAM16_POWER):
    return 10 * np.log10(power / np.mean(np.asarray(err) ** 2, axis=-1))
