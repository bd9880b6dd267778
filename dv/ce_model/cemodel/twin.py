"""Double-precision twin of the estimator."""

import numpy as np

from . import fmt as F
from .channel import zc_sequence


def estimate(desc, ya, yb):
    """Float estimates h [64, 8, N] from complex pilot blocks ya, yb [64, N].

    Same windows, offsets, noise taps, threshold and mask as the design, with
    exact products and unitary transforms at every N.
    """
    n = desc.n
    xc = np.conj(zc_sequence(desc.q, n))
    a = ya * xc
    b = yb * xc
    frames = np.stack(((a + b) / 2, (a - b) / 2), axis=1)
    taps = np.fft.ifft(frames, axis=-1) * np.sqrt(n)
    power = np.abs(taps) ** 2

    quarter = n // 4
    offset = np.arange(n) % quarter
    noise = (offset >= desc.taps) & (offset < desc.taps + desc.noise_taps)
    mean_noise = power[:, :, noise].mean()
    sigma2 = 2.0 * mean_noise
    level = desc.t / 16.0 * mean_noise

    kept = np.zeros((F.NANT, F.NUSR, n), dtype=complex)
    for u in range(F.NUSR):
        if not (desc.mask >> u) & 1:
            continue
        first = (u % 4) * quarter
        seg = taps[:, u // 4, first:first + desc.taps]
        kept[:, u, :desc.taps] = np.where(np.abs(seg) ** 2 < level, 0, seg)
    h = np.fft.fft(kept, axis=-1) / np.sqrt(n)
    return dict(h=h, sigma2=sigma2, level=level, taps=taps)
