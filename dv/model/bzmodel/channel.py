"""Channels, symbols and noise for the model and the testbench cases."""

import numpy as np

NANT = 64
NUSR = 8
ES = [2, 10, 42, 170]
H_LIMIT = 2047
Y_LIMIT = 32767
DEFAULT_LEVEL = 400.0
NOISE_VAR_MAX = 65535


def gray_levels(bits, mb):
    """PAM levels of the binary reflected Gray map, bits[..., mb]."""
    s = 1 - 2 * bits.astype(np.int64)
    v = np.ones(bits.shape[:-1], dtype=np.int64)
    for k in range(mb - 1, 0, -1):
        v = (1 << (mb - k)) - s[..., k] * v
    return s[..., 0] * v


def qam_symbols(rng, mod, count):
    """Random unit-energy QAM symbols and their bits (I bits then Q bits)."""
    mb = mod + 1
    bits = rng.integers(0, 2, (count, 2 * mb))
    re = gray_levels(bits[:, :mb], mb)
    im = gray_levels(bits[:, mb:], mb)
    return (re + 1j * im) / np.sqrt(ES[mod]), bits


def user_gains_db(spread_db, user_db=None):
    if user_db is not None:
        return np.asarray(user_db, dtype=float)
    return -np.linspace(0.0, spread_db, NUSR)


def multipath(rng, n, cp, taps, shape):
    """Frequency response [n, *shape] of a channel with unit mean power.

    Delays are distinct and below the prefix, with an exponential power
    delay profile whose decay constant is a third of the prefix.
    """
    span = max(1, cp)
    ntap = max(1, min(taps, span))
    delays = np.array([0])
    if ntap > 1:
        delays = np.sort(np.concatenate((delays, rng.choice(np.arange(1, span), ntap - 1, replace=False))))
    pdp = np.exp(-delays / max(1.0, span / 3.0))
    pdp /= pdp.sum()
    coef = (rng.normal(size=(ntap,) + shape) + 1j * rng.normal(size=(ntap,) + shape)) / np.sqrt(2)
    coef *= np.sqrt(pdp).reshape((ntap,) + (1,) * len(shape))
    k = np.arange(n)
    phase = np.exp(-2j * np.pi * np.outer(k, delays) / n)
    return np.tensordot(phase, coef, axes=(1, 0))


def quantize(x, limit):
    re = np.clip(np.round(x.real), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.round(x.imag), -limit - 1, limit).astype(np.int64)
    return re, im


class Slot:
    """One slot of generated data: channel estimates and its blocks."""

    def __init__(self, rng, n, mask, mods, nblk, snr_db=20.0, spread_db=0.0, user_db=None,
                 taps=3, cp=None, noise_var=None, level=DEFAULT_LEVEL, clone=(), inactive_full=False):
        self.n = n
        self.mask = mask
        self.mods = list(mods)
        cp = n // 8 if cp is None else cp
        gains = 10 ** (user_gains_db(spread_db, user_db) / 10)
        if noise_var is not None:
            power = level ** 2
            sigma2 = noise_var / 4.0
        else:
            power = min(level ** 2, (NOISE_VAR_MAX / 4.0) * 10 ** (snr_db / 10))
            sigma2 = power / 10 ** (snr_db / 10)
            noise_var = int(np.clip(np.round(4 * sigma2), 1, NOISE_VAR_MAX))
        self.noise_var = noise_var
        self.sigma2 = sigma2
        resp = multipath(rng, n, cp, taps, (NANT, NUSR))
        # a cloned user shares another's channel, which makes G singular
        for src, dst in clone:
            resp[:, :, dst] = resp[:, :, src]
        self.h_true = resp * np.sqrt(power * gains)[None, None, :]
        self.h_re, self.h_im = quantize(self.h_true, H_LIMIT)
        # inactive users' estimates at full scale must not move the block exponent
        if inactive_full:
            for u in range(NUSR):
                if not (mask >> u) & 1:
                    self.h_re[:, :, u] = H_LIMIT
                    self.h_im[:, :, u] = -H_LIMIT - 1
        self.blocks = [self._block(rng) for _ in range(nblk)]

    def _block(self, rng):
        # We draw y = H x + n per subcarrier, x being the unitary DFT of the
        # time-domain symbols, which equals convolution with the prefix removed.
        n = self.n
        x = np.zeros((NUSR, n), dtype=complex)
        bits = []
        for u in range(NUSR):
            if (self.mask >> u) & 1:
                sym, b = qam_symbols(rng, self.mods[u], n)
                x[u] = sym
                bits.append(b)
            else:
                bits.append(None)
        xf = np.fft.fft(x, axis=1) / np.sqrt(n)
        y = np.einsum("kau,uk->ka", self.h_true, xf)
        y += (rng.normal(size=y.shape) + 1j * rng.normal(size=y.shape)) * np.sqrt(self.sigma2 / 2)
        y_re, y_im = quantize(y, Y_LIMIT)
        return dict(x=x, bits=bits, y_re=y_re, y_im=y_im)
