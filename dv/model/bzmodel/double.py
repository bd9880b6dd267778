"""Double-precision twin of the detection algorithm."""

import numpy as np

from . import arith as A

ES = np.array([2.0, 10.0, 42.0, 170.0])
GAMMA_MIN = A.GAMMA_MIN / 2.0 ** 17
RHO_MAX = 0.99
B_MAX = 131071 * 2.0 ** A.B_EXP_MAX


def llr_recursion(yg, b, mb):
    """Max-log LLRs in units of 1/4 for grid values yg, trailing axis of mb."""
    lam = [b * yg]
    for k in range(1, mb):
        lam.append(b * 2.0 ** (mb - k) - np.abs(lam[k - 1]))
    return lam


def nested(values, mb):
    v = np.ones_like(values[0])
    for k in range(mb - 1, 0, -1):
        v = 2.0 ** (mb - k) - values[k] * v
    return values[0] * v


def detect(h, y, noise_var, mods, mask, passes):
    """h [N, 64, 8] complex, y [B, N, 64] complex. Returns per-pass estimates,
    final LLRs per user [B, N, 2 mb] and the scalars of every pass."""
    nb, n, _ = y.shape
    act = np.array([(mask >> u) & 1 for u in range(8)], dtype=bool)
    sigma2 = noise_var / 4.0
    g = np.einsum("kau,kav->kuv", h.conj(), h)
    z = np.einsum("kau,bka->bku", h.conj(), y)
    g = np.where(act[None, :, None] & act[None, None, :], g, 0)
    z = np.where(act[None, None, :], z, 0)

    rho = np.zeros((nb, 8))
    sbar = np.zeros((nb, 8, n), dtype=complex)
    xb = np.zeros((nb, n, 8), dtype=complex)
    xt_passes = []
    llr = [None] * 8
    gammas = []
    for p in range(1, passes + 1):
        pass1 = p == 1
        final = p == passes
        if pass1:
            rho[:] = 0
            sbar[:] = 0
            xb[:] = 0
        lu = sigma2 / (1.0 - rho ** 2)
        amat = np.broadcast_to(g, (nb,) + g.shape).copy()
        idx = np.arange(8)
        amat[:, :, idx, idx] += lu[:, None, :]
        amat[:, :, ~act, :] = 0
        amat[:, :, :, ~act] = 0
        amat[:, :, ~act, ~act] = 1.0
        r = z - np.einsum("kuv,bkv->bku", g, xb)
        e = np.linalg.solve(amat, r[..., None])[..., 0]
        ainv_diag = np.real(np.diagonal(np.linalg.inv(amat), axis1=2, axis2=3))
        t = lu[:, None, :] * ainv_diag
        gamma = np.maximum(GAMMA_MIN, 1.0 - t.mean(axis=1))
        gamma = np.where(act[None, :], gamma, 1.0)
        gammas.append(gamma)
        yt = np.fft.ifft(e, axis=1) * np.sqrt(n)
        yt = yt.transpose(0, 2, 1)
        xt = sbar + yt / gamma[:, :, None]
        xt = np.where(act[None, :, None], xt, 0)
        xt_passes.append(xt)
        q = 1.0 - rho ** 2
        s2 = q * np.maximum(1.0 - gamma, 2.0 ** -17) / gamma
        new_sbar = np.zeros_like(sbar)
        new_rho = np.zeros_like(rho)
        for u in range(8):
            if not act[u]:
                continue
            mod = mods[u]
            mb = mod + 1
            b = np.minimum(16.0 / (s2[:, u] * ES[mod]), B_MAX)[:, None]
            yg = xt[:, u] * np.sqrt(ES[mod])
            lam_i = llr_recursion(yg.real, b, mb)
            lam_q = llr_recursion(yg.imag, b, mb)
            if final:
                llr[u] = np.stack(lam_i + lam_q, axis=-1)
                continue
            xm_i = nested([np.tanh(v / 8.0) for v in lam_i], mb)
            xm_q = nested([np.tanh(v / 8.0) for v in lam_q], mb)
            xh_i = nested([np.where(v >= 0, 1.0, -1.0) for v in lam_i], mb)
            xh_q = nested([np.where(v >= 0, 1.0, -1.0) for v in lam_q], mb)
            new_sbar[:, u] = (xm_i + 1j * xm_q) / np.sqrt(ES[mod])
            racc = (xm_i * xh_i + xm_q * xh_q).mean(axis=1) / ES[mod]
            new_rho[:, u] = np.clip(racc, 0.0, RHO_MAX)
        if not final:
            sbar = new_sbar
            rho = new_rho
            xb = (np.fft.fft(sbar, axis=2) / np.sqrt(n)).transpose(0, 2, 1)
    return dict(xt=xt_passes, llr=llr, gamma=gammas, rho=rho)
