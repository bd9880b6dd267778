"""Bit-exact slot computation of the estimator, vectorized over antennas."""

import numpy as np

from . import fmt as F
from . import xf


def rnd(x, f):
    return (x + (np.int64(1) << (f - 1))) >> f


def sat(x, w):
    return np.clip(x, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def pilot_product(y_re, y_im, c, s):
    """A = sat(rnd(y conj(X), 15), 18), Q16.1, for y [..., N] and conj(X) = c + j s."""
    re = sat(rnd(y_re * c - y_im * s, 15), F.PROD_W)
    im = sat(rnd(y_re * s + y_im * c, 15), F.PROD_W)
    return re, im


def window_masks(desc):
    """Per tap t: window w, offset o, kept and noise flags."""
    n = desc.n
    t = np.arange(n)
    quarter = n // 4
    offset = t % quarter
    kept = offset < desc.taps
    noise = (offset >= desc.taps) & (offset < desc.taps + desc.noise_taps)
    return t // quarter, offset, kept, noise


def noise_var_of(total, desc):
    half = 1 if desc.n == 128 else 0
    return int(min(max(int(rnd(np.int64(total), 10 + desc.m - half)), 1), F.NV_MAX))


def level_of(total, desc):
    return (desc.t * int(total)) >> (13 + desc.m)


def estimate(desc, ya_re, ya_im, yb_re, yb_im):
    """One slot from its pilot blocks A and B, y [64 antennas, N] Q15.0.

    Returns a dict with every intermediate the testbench or a unit test may
    need: products a/b, taps [64, 2, N], noise sum, noise_var, level, the
    zeroed-tap mask, estimates h [64, 8, N] and per-user saturation counts.
    """
    n = desc.n
    c, s = F.zc_conj(desc.q, n)

    # pilot products
    a_re, a_im = pilot_product(np.asarray(ya_re, dtype=np.int64), np.asarray(ya_im, dtype=np.int64), c, s)
    b_re, b_im = pilot_product(np.asarray(yb_re, dtype=np.int64), np.asarray(yb_im, dtype=np.int64), c, s)

    # S and D frames, Q16.5
    x_re = np.stack((a_re + b_re, a_re - b_re), axis=1) << 3
    x_im = np.stack((a_im + b_im, a_im - b_im), axis=1) << 3

    # IDFT and taps
    out_re, out_im = xf.inverse_dft_array(x_re, x_im)
    tap_re = sat(rnd(out_re, 3), F.TAP_W)
    tap_im = sat(rnd(out_im, 3), F.TAP_W)
    power = tap_re * tap_re + tap_im * tap_im

    # noise sum and threshold level
    window, offset, kept, noise = window_masks(desc)
    total = int(power[:, :, noise].sum())
    noise_var = noise_var_of(total, desc)
    level = level_of(total, desc)

    # DFT input per antenna and user
    quarter = n // 4
    din_re = np.zeros((F.NANT, F.NUSR, n), dtype=np.int64)
    din_im = np.zeros((F.NANT, F.NUSR, n), dtype=np.int64)
    zeroed = np.zeros((F.NANT, F.NUSR, desc.taps), dtype=bool)
    for u in range(F.NUSR):
        first = (u % 4) * quarter
        sel = slice(first, first + desc.taps)
        frame = u // 4
        tr = tap_re[:, frame, sel]
        ti = tap_im[:, frame, sel]
        weak = power[:, frame, sel] < level
        zeroed[:, u] = weak
        if not (desc.mask >> u) & 1:
            continue
        din_re[:, u, :desc.taps] = np.where(weak, 0, tr) << 3
        din_im[:, u, :desc.taps] = np.where(weak, 0, ti) << 3

    # DFT and estimates
    f_re, f_im = xf.forward_dft_array(din_re, din_im)
    h_re = sat(rnd(f_re, 5), F.EST_W)
    h_im = sat(rnd(f_im, 5), F.EST_W)
    clipped = (h_re != rnd(f_re, 5)) | (h_im != rnd(f_im, 5))
    active = np.array([(desc.mask >> u) & 1 for u in range(F.NUSR)], dtype=bool)
    sat_count = [int(clipped[:, u].sum()) if active[u] else 0 for u in range(F.NUSR)]

    return dict(a_re=a_re, a_im=a_im, b_re=b_re, b_im=b_im, tap_re=tap_re, tap_im=tap_im,
                power=power, noise_sum=total, noise_var=noise_var, level=level, zeroed=zeroed,
                h_re=h_re, h_im=h_im, sat=sat_count, window=window, offset=offset, kept=kept,
                noise=noise)


def taps_of_user(result, desc, u):
    """Kept taps [64, L] of user u as (re, im) arrays."""
    first = (u % 4) * (desc.n // 4)
    sel = slice(first, first + desc.taps)
    return result["tap_re"][:, u // 4, sel], result["tap_im"][:, u // 4, sel]
