"""Channels, quantized estimates and QAM symbols for the precoder's cases and accuracy runs."""

import numpy as np

from . import fmt as F

LEVEL = 400.0
H_LIMIT = (1 << (F.H_W - 1)) - 1
SYM_RMS = 4096.0
QAM_ORDERS = (4, 16, 64, 256)


def user_gains_db(spread_db=0.0, user_db=None):
    if user_db is not None:
        return np.asarray(user_db, dtype=float)
    return -np.linspace(0.0, spread_db, F.NUSR)


def multipath(rng, n, paths, max_delay, shape):
    """Taps [max_delay + 1, *shape] of unit mean total power, exponential delay profile."""
    count = max(1, min(paths, max_delay + 1))
    delays = np.array(sorted([0] + list(rng.choice(np.arange(1, max_delay + 1), count - 1, replace=False))),
                      dtype=int) if count > 1 else np.array([0])
    pdp = np.exp(-delays / max(1.0, max_delay / 3.0))
    pdp /= pdp.sum()
    taps = np.zeros((max_delay + 1,) + shape, dtype=complex)
    coef = (rng.normal(size=(count,) + shape) + 1j * rng.normal(size=(count,) + shape)) / np.sqrt(2)
    taps[delays] = coef * np.sqrt(pdp).reshape((count,) + (1,) * len(shape))
    return taps


def quantize(x, limit):
    re = np.clip(np.floor(x.real + 0.5), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.floor(x.imag + 0.5), -limit - 1, limit).astype(np.int64)
    return re, im


def alpha_for(snr_db, level=LEVEL):
    """alpha (UQ22.2) for regularized zero forcing, 8 sigma^2 / P in channel LSB^2 times four.

    The SNR is the received SNR of a user at the level with the total transmit
    power spread over the antennas, so sigma^2 / P = level^2 / SNR.
    """
    return int(min((1 << F.ALPHA_W) - 1, np.floor(4 * F.NUSR * level ** 2 / 10 ** (snr_db / 10) + 0.5)))


class Channel:
    """Channel of one slot: the double channel h_true [64, 8, N] and its 12-bit estimate."""

    def __init__(self, rng, n, spread_db=0.0, user_db=None, paths=4, max_delay=None, level=LEVEL, near_singular=0.0):
        if max_delay is None:
            max_delay = n // 8
        self.n = n
        self.level = level
        gains = 10 ** (user_gains_db(spread_db, user_db) / 10)
        taps = multipath(rng, n, paths, max_delay, (F.NANT, F.NUSR))
        if near_singular:
            # user 1 nearly repeats user 0
            mix = rng.normal(size=taps[:, :, 1].shape) + 1j * rng.normal(size=taps[:, :, 1].shape)
            taps[:, :, 1] = taps[:, :, 0] + near_singular * mix / np.sqrt(2)
        taps = taps * (level * np.sqrt(gains))[None, None, :]
        phase = np.exp(-2j * np.pi * np.outer(np.arange(max_delay + 1), np.arange(n)) / n)
        self.h_true = np.einsum("dau,dk->auk", taps, phase)
        self.h_re, self.h_im = quantize(self.h_true, H_LIMIT)

    @property
    def h(self):
        return self.h_re + 1j * self.h_im


def qam(rng, shape, order=16, rms=SYM_RMS):
    """QAM symbols at an RMS amplitude (4,096 for S_ref), rounded and saturated to Q15.0."""
    side = int(round(np.sqrt(order)))
    levels = 2 * np.arange(side) - (side - 1)
    scale = rms / np.sqrt(2 * np.mean(levels ** 2.0))
    re = levels[rng.integers(0, side, shape)] * scale
    im = levels[rng.integers(0, side, shape)] * scale
    top = (1 << (F.SYM_W - 1)) - 1
    return (np.clip(np.floor(re + 0.5), -top - 1, top).astype(np.int64),
            np.clip(np.floor(im + 0.5), -top - 1, top).astype(np.int64))


def limits_for(rng, spread_db=3.0, top=1024):
    """Per-antenna limits spread over a few dB below a top value."""
    db = -rng.uniform(0.0, spread_db, F.NANT)
    return [max(1, int(top * 10 ** (x / 10))) for x in db]
