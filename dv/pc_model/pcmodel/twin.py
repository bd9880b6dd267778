"""Double-precision twin of the precoder."""

import numpy as np
import scipy.linalg

from . import fmt as F


def prepare(h, mask, alpha, limits):
    """Float precoder of one slot from the channel h [64, 8, N] (complex).

    C = Hc^H Hc + alpha I over the active users with alpha in LSB^2
    (the descriptor's UQ22.2 value over four), A = C^-1, W = Hc A, p_a the
    mean row power of W and beta = sqrt(min_a P_a / (S_ref p_a)), unrounded.
    """
    n = h.shape[2]
    act = np.flatnonzero(F.active(mask))
    hc = np.conj(np.transpose(h, (2, 0, 1)))[:, :, act]
    w = np.zeros((n, F.NANT, F.NUSR), dtype=complex)
    a_full = np.zeros((n, F.NUSR, F.NUSR), dtype=complex)
    check = 0.0
    for k in range(n):
        c = hc[k].conj().T @ hc[k] + (alpha / 4.0) * np.eye(act.size)
        a = scipy.linalg.inv(c, check_finite=True)
        a = (a + a.conj().T) / 2
        check = max(check, np.abs(c @ a - np.eye(act.size)).max()) if act.size else check
        a_full[k][np.ix_(act, act)] = a
        w[k][:, act] = hc[k] @ a
    p = (np.abs(w) ** 2).sum(axis=2).mean(axis=0)
    lim = np.asarray(limits, dtype=float) * F.LIMIT_UNIT
    with np.errstate(divide="ignore"):
        ratio = np.where(p > 0, lim / (F.S_REF * np.where(p > 0, p, 1)), np.inf)
    c = int(np.argmin(ratio))
    beta = float(np.sqrt(ratio[c])) if np.isfinite(ratio[c]) else np.inf
    return dict(w=w, a=a_full, p=p, beta=beta, c=c, inverse_check=check)


def precode(prep, s, mask):
    """x [N, 64] = beta W s for complex symbols s [N, 8], masked users taken as 0."""
    s = np.where(np.array(F.active(mask))[None, :], s, 0)
    return prep["beta"] * np.einsum("kau,ku->ka", prep["w"], s)
