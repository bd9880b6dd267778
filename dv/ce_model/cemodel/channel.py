"""Channels and pilot blocks for the estimator's cases and accuracy runs."""

import numpy as np

from . import fmt as F

LEVEL = 400.0
Y_LIMIT = 32767


def user_gains_db(spread_db=0.0, user_db=None):
    if user_db is not None:
        return np.asarray(user_db, dtype=float)
    return -np.linspace(0.0, spread_db, F.NUSR)


def zc_sequence(q, n):
    k = np.arange(n)
    return np.exp(-1j * np.pi * q * k * k / n)


def user_pilots(q, n):
    """X_u(k) for blocks A and B, [2, 8, N]: cover and cyclic shift applied."""
    x = zc_sequence(q, n)
    k = np.arange(n)
    out = np.zeros((2, F.NUSR, n), dtype=complex)
    for u in range(F.NUSR):
        shifted = x * np.exp(-2j * np.pi * (u % 4) * k / 4)
        out[0, u] = shifted
        out[1, u] = shifted if u < 4 else -shifted
    return out


def multipath(rng, n, paths, max_delay, shape, last_at_max=False):
    """Taps [max_delay + 1, *shape] of unit mean total power.

    Delays are distinct in [0, max_delay] with an exponential power delay
    profile whose decay constant is a third of the spread. With last_at_max
    the last path sits exactly at max_delay.
    """
    count = max(1, min(paths, max_delay + 1))
    delays = [0]
    if count > 1:
        pool = np.arange(1, max_delay + 1)
        if last_at_max:
            rest = rng.choice(pool[:-1], count - 2, replace=False) if count > 2 else []
            delays = sorted([0, max_delay] + list(rest))
        else:
            delays = sorted([0] + list(rng.choice(pool, count - 1, replace=False)))
    delays = np.array(delays, dtype=int)
    pdp = np.exp(-delays / max(1.0, max_delay / 3.0))
    pdp /= pdp.sum()
    taps = np.zeros((max_delay + 1,) + shape, dtype=complex)
    coef = (rng.normal(size=(count,) + shape) + 1j * rng.normal(size=(count,) + shape)) / np.sqrt(2)
    taps[delays] = coef * np.sqrt(pdp).reshape((count,) + (1,) * len(shape))
    return taps


def quantize(x, limit):
    re = np.clip(np.round(x.real), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.round(x.imag), -limit - 1, limit).astype(np.int64)
    return re, im


def noise_power(snr_db, level=LEVEL):
    """Channel power per user and antenna and sigma^2 at an SNR.

    The strongest user sits at level^2, lowered where needed so that sigma^2
    stays within the range of noise_var (UQ14.2).
    """
    power = min(level ** 2, (F.NV_MAX / 4.0) * 10 ** (snr_db / 10))
    return power, power / 10 ** (snr_db / 10)


class Slot:
    """Channel and pilot blocks of one slot."""

    def __init__(self, rng, desc, snr_db=30.0, spread_db=0.0, user_db=None, paths=3, max_delay=None,
                 last_at_max=False, level=LEVEL, noise=True, sigma2=None):
        n = desc.n
        if max_delay is None:
            max_delay = min(desc.taps - 1, n // 8)
        self.desc = desc
        self.max_delay = max_delay
        power, default_sigma2 = noise_power(snr_db, level)
        sigma2 = default_sigma2 if sigma2 is None else sigma2
        self.sigma2 = sigma2 if noise else 0.0
        gains = 10 ** (user_gains_db(spread_db, user_db) / 10)
        taps = multipath(rng, n, paths, max_delay, (F.NANT, F.NUSR), last_at_max)
        self.taps = taps * np.sqrt(power * gains)[None, None, :]
        # H[a, u, k]
        phase = np.exp(-2j * np.pi * np.outer(np.arange(max_delay + 1), np.arange(n)) / n)
        self.h_true = np.einsum("dau,dk->auk", self.taps, phase)
        x = user_pilots(desc.q, n)
        y = np.einsum("auk,buk->bak", self.h_true, x)
        if noise:
            y = y + (rng.normal(size=y.shape) + 1j * rng.normal(size=y.shape)) * np.sqrt(sigma2 / 2)
        self.y_float = y
        self.ya_re, self.ya_im = quantize(y[0], Y_LIMIT)
        self.yb_re, self.yb_im = quantize(y[1], Y_LIMIT)
