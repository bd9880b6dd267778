"""The arith.py operators on int64 numpy arrays."""

import numpy as np

from . import arith as A

# Every intermediate of the specification stays below 2^62, so int64 is exact.
I64 = np.int64
RECIP_TABLE = np.array(A.RECIP_TABLE, dtype=I64)
TANH = np.array(A.TANH, dtype=I64)


def rnd(x, f):
    """rnd with a shift that is a positive scalar or a positive array."""
    f = np.asarray(f, dtype=I64)
    if np.any(f <= 0):
        raise ValueError("vec.rnd needs positive shifts")
    return (x + (I64(1) << (f - 1))) >> f


def rnd_any(x, f):
    f = np.asarray(f, dtype=I64)
    pos = np.maximum(f, 1)
    right = (x + (I64(1) << (pos - 1))) >> pos
    left = x << np.maximum(-f, 0)
    return np.where(f > 0, right, left)


def sat(x, w):
    return np.clip(x, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def usat(x, w):
    return np.clip(x, 0, (1 << w) - 1)


def bitlen(x):
    x = np.asarray(x, dtype=I64)
    return np.where(x > 0, np.frexp(x.astype(np.float64))[1], 0).astype(I64)


def norm(x, e):
    x = np.asarray(x, dtype=I64)
    p = bitlen(x) - 17
    m = np.where(p >= 0, x >> np.maximum(p, 0), x << np.maximum(-p, 0))
    ez = np.where(x == 0, 0, e + p)
    return m, ez.astype(I64)


def recip(m, e):
    i = (m >> 9) & 0x7F
    y0 = RECIP_TABLE[i]
    t = m * y0
    c = ((I64(1) << 34) - t) >> 17
    y1 = (y0 * c) >> 16
    return norm(y1, -33 - e)


def cmul(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br


# Front end

def gram_and_mf(hr, hi, yr, yi, mask):
    """G and z mantissas of one slot and block.

    hr, hi: [N, 64, 8] channel estimates. yr, yi: [N, 64] or [B, N, 64]
    antenna samples. Returns gd [N, 8], go_re, go_im [N, 28], s [N] and
    zm_re, zm_im [..., N, 8].
    """
    hr = np.asarray(hr, dtype=I64)
    hi = np.asarray(hi, dtype=I64)
    # G[u][v] = sum conj(h_u) h_v
    g_re = np.einsum("kau,kav->kuv", hr, hr) + np.einsum("kau,kav->kuv", hi, hi)
    g_im = np.einsum("kau,kav->kuv", hr, hi) - np.einsum("kau,kav->kuv", hi, hr)
    act = np.array([(mask >> u) & 1 for u in range(8)], dtype=bool)
    diag = np.einsum("kuu->ku", g_re)
    top = np.max(np.where(act[None, :], diag, 0), axis=1)
    s = np.minimum(A.S_MAX, np.maximum(0, bitlen(top) - A.G_TOP))
    s1 = np.maximum(s, 1)
    keep = s == 0

    def scale(x, ss, ss1, kp):
        return sat(np.where(kp, x, (x + (I64(1) << (ss1 - 1))) >> ss1), 18)

    gd = scale(diag, s[:, None], s1[:, None], keep[:, None])
    iu = np.array([u for u, _ in A.OFF_PAIRS])
    iv = np.array([v for _, v in A.OFF_PAIRS])
    go_re = scale(g_re[:, iu, iv], s[:, None], s1[:, None], keep[:, None])
    go_im = scale(g_im[:, iu, iv], s[:, None], s1[:, None], keep[:, None])
    zm_re, zm_im = None, None
    if yr is not None:
        zm_re, zm_im = matched_filter(hr, hi, yr, yi, s)
    return dict(gd=gd, go_re=go_re, go_im=go_im, s=s, zm_re=zm_re, zm_im=zm_im,
                g_re=g_re, g_im=g_im)


def matched_filter(hr, hi, yr, yi, s):
    """zm [..., N, 8] from h [N, 64, 8], y [..., N, 64] and the block exponents s [N]."""
    hr = np.asarray(hr, dtype=I64)
    hi = np.asarray(hi, dtype=I64)
    yr = np.asarray(yr, dtype=I64)
    yi = np.asarray(yi, dtype=I64)
    z_re = np.einsum("kau,...ka->...ku", hr, yr) + np.einsum("kau,...ka->...ku", hi, yi)
    z_im = np.einsum("kau,...ka->...ku", hr, yi) - np.einsum("kau,...ka->...ku", hi, yr)
    sz = np.asarray(s, dtype=I64)[:, None] + A.Z_OFFSET
    return sat(rnd(z_re, sz), 18), sat(rnd(z_im, sz), 18)


# Subcarrier solver over K subcarriers at once

def solve(gd, go_re, go_im, s, zm_re, zm_im, xb_re, xb_im, lu, act, erase, pass1):
    """Solver of the design specification for K subcarriers.

    gd [K, 8], go_* [K, 28], s [K], zm_* [K, 8], xb_* [K, 8] (ignored in pass
    1), lu [K, 8] or [8], act [K, 8] or [8] bool, erase [K] or scalar bool.
    Returns e_re, e_im [K, 8], t [K, 8], pivot [K, 8] bool.
    """
    gd = np.asarray(gd, dtype=I64)
    kn = gd.shape[0]
    act = np.broadcast_to(np.asarray(act, dtype=bool), (kn, 8))
    erase = np.broadcast_to(np.asarray(erase, dtype=bool), (kn,))
    live = act & ~erase[:, None]
    lu = np.broadcast_to(np.asarray(lu, dtype=I64), (kn, 8))
    s = np.asarray(s, dtype=I64)
    zero = np.zeros(kn, dtype=I64)

    # masking
    zr = np.where(live, zm_re, 0)
    zi = np.where(live, zm_im, 0)
    g_re = [[zero] * 8 for _ in range(8)]
    g_im = [[zero] * 8 for _ in range(8)]
    for u in range(8):
        g_re[u][u] = np.where(act[:, u], gd[:, u], 0)
    for o, (u, v) in enumerate(A.OFF_PAIRS):
        both = act[:, u] & act[:, v]
        g_re[u][v] = np.where(both, go_re[:, o], 0)
        g_im[u][v] = np.where(both, go_im[:, o], 0)
        g_re[v][u] = g_re[u][v]
        g_im[v][u] = -g_im[u][v]

    # loaded matrix and equilibration
    lm = usat(rnd(lu, s[:, None] + 2), 17)
    adiag = np.where(act, np.minimum(gd + lm, (1 << 17) - 1), A.INACTIVE_DIAG)
    amax = np.max(adiag, axis=1)
    q = np.minimum(A.Q_MAX, (bitlen(amax)[:, None] - bitlen(adiag)) >> 1)
    a_re = [[zero] * 8 for _ in range(8)]
    a_im = [[zero] * 8 for _ in range(8)]
    for u in range(8):
        a_re[u][u] = np.where(adiag[:, u] > 0, adiag[:, u] << (2 * q[:, u]), adiag[:, u])
        for v in range(u + 1, 8):
            shift = q[:, u] + q[:, v]
            a_re[u][v] = sat(g_re[u][v] << shift, 18)
            a_im[u][v] = sat(g_im[u][v] << shift, 18)
            a_re[v][u] = a_re[u][v]
            a_im[v][u] = -a_im[u][v]

    # residual
    if pass1:
        r_re = [sat(zr[:, u] << q[:, u], 18) for u in range(8)]
        r_im = [sat(zi[:, u] << q[:, u], 18) for u in range(8)]
    else:
        r_re, r_im = [], []
        for u in range(8):
            acc_re = zr[:, u] << 15
            acc_im = zi[:, u] << 15
            for v in range(8):
                pr, pi = cmul(g_re[u][v], g_im[u][v], xb_re[:, v], xb_im[:, v])
                acc_re = acc_re - pr
                acc_im = acc_im - pi
            r_re.append(sat(rnd(acc_re, 15 - q[:, u]), 18))
            r_im.append(sat(rnd(acc_im, 15 - q[:, u]), 18))

    # pivot floor
    pfloor = np.maximum(1, amax >> 10)

    # LDL^H
    uu_re = [[zero] * 8 for _ in range(8)]
    uu_im = [[zero] * 8 for _ in range(8)]
    l_re = [[zero] * 8 for _ in range(8)]
    l_im = [[zero] * 8 for _ in range(8)]
    ym = [None] * 8
    sh = [None] * 8
    pivot = np.zeros((kn, 8), dtype=bool)
    for j in range(8):
        acc = a_re[j][j] << 12
        for k in range(j):
            acc = acc - (uu_re[j][k] * l_re[j][k] + uu_im[j][k] * l_im[j][k])
        dt = rnd(acc, 12)
        dj = np.minimum(np.maximum(dt, pfloor), (1 << 17) - 1)
        pivot[:, j] = (dt < pfloor) & live[:, j]
        nm, ne = norm(dj, 0)
        ym[j], ye = recip(nm, ne)
        sh[j] = -ye
        for i in range(j + 1, 8):
            acc_re = a_re[i][j] << 12
            acc_im = a_im[i][j] << 12
            for k in range(j):
                # uu[i][k] * conj(l[j][k])
                acc_re = acc_re - (uu_re[i][k] * l_re[j][k] + uu_im[i][k] * l_im[j][k])
                acc_im = acc_im - (uu_im[i][k] * l_re[j][k] - uu_re[i][k] * l_im[j][k])
            uu_re[i][j] = sat(rnd(acc_re, 12), 18)
            uu_im[i][j] = sat(rnd(acc_im, 12), 18)
            l_re[i][j] = sat(rnd(uu_re[i][j] * ym[j], sh[j] - 12), 18)
            l_im[i][j] = sat(rnd(uu_im[i][j] * ym[j], sh[j] - 12), 18)

    # forward substitution
    w_re, w_im = [], []
    for i in range(8):
        acc_re = r_re[i] << 12
        acc_im = r_im[i] << 12
        for k in range(i):
            pr, pi = cmul(l_re[i][k], l_im[i][k], w_re[k], w_im[k])
            acc_re = acc_re - pr
            acc_im = acc_im - pi
        w_re.append(sat(rnd(acc_re, 12), 18))
        w_im.append(sat(rnd(acc_im, 12), 18))

    # diagonal scaling
    v_re = [sat(rnd(w_re[i] * ym[i], sh[i] - 15), 18) for i in range(8)]
    v_im = [sat(rnd(w_im[i] * ym[i], sh[i] - 15), 18) for i in range(8)]

    # back substitution and unscaling
    es_re = [zero] * 8
    es_im = [zero] * 8
    for i in range(7, -1, -1):
        acc_re = v_re[i] << 12
        acc_im = v_im[i] << 12
        for j in range(i + 1, 8):
            # conj(l[j][i]) * es[j]
            pr, pi = cmul(l_re[j][i], -l_im[j][i], es_re[j], es_im[j])
            acc_re = acc_re - pr
            acc_im = acc_im - pi
        es_re[i] = sat(rnd(acc_re, 12), 18)
        es_im[i] = sat(rnd(acc_im, 12), 18)
    e_re = np.where(act, sat(np.stack(es_re, axis=1) << q, 18), 0)
    e_im = np.where(act, sat(np.stack(es_im, axis=1) << q, 18), 0)

    # gamma terms
    t = np.zeros((kn, 8), dtype=I64)
    for u in range(8):
        mi_re = [None] * 8
        mi_im = [None] * 8
        mi_re[u] = np.full(kn, 4096, dtype=I64)
        mi_im[u] = zero
        acc_t = usat(rnd_any(lm[:, u] * ym[u], sh[u] - 12 - 2 * q[:, u]), 17) * 4096
        for j in range(u + 1, 8):
            acc_re = zero
            acc_im = zero
            for k in range(u, j):
                pr, pi = cmul(l_re[j][k], l_im[j][k], mi_re[k], mi_im[k])
                acc_re = acc_re - pr
                acc_im = acc_im - pi
            mi_re[j] = sat(rnd(acc_re, 12), 18)
            mi_im[j] = sat(rnd(acc_im, 12), 18)
            msq = usat(rnd(mi_re[j] * mi_re[j] + mi_im[j] * mi_im[j], 12), 17)
            aa = usat(rnd_any(lm[:, u] * ym[j], sh[j] - 12 - 2 * q[:, u]), 17)
            acc_t = acc_t + aa * msq
        t[:, u] = np.where(live[:, u], usat(rnd(acc_t, 7), 18), 0)

    return e_re, e_im, t, pivot


# Transforms over the last axis

_TW_CACHE = {}


def _twiddles(length, conj):
    key = (length, conj)
    if key not in _TW_CACHE:
        q = length // 4
        wr = np.zeros((2, 2, q), dtype=I64)
        wi = np.zeros((2, 2, q), dtype=I64)
        for n1 in (0, 1):
            for n2 in (0, 1):
                for n3 in range(q):
                    w = A.twiddle(length, n3 * (n1 + 2 * n2))
                    wr[n1, n2, n3] = w[0]
                    wi[n1, n2, n3] = -w[1] if conj else w[1]
        _TW_CACHE[key] = (wr, wi)
    return _TW_CACHE[key]


def _scale(x, width=18):
    return sat((x + 1) >> 1, width)


def _tw(xr, xi, wr, wi, width=18):
    pr, pi = cmul(xr, xi, wr, wi)
    return sat((pr + (1 << 15)) >> 16, width), sat((pi + (1 << 15)) >> 16, width)


def dft(xr, xi, width=18):
    """Fixed-point DFT along the last axis, natural in, bit-reversed out."""
    xr = np.array(xr, dtype=I64)
    xi = np.array(xi, dtype=I64)
    lead = xr.shape[:-1]
    size = xr.shape[-1]
    length = size
    while length >= 4:
        q = length // 4
        shp = lead + (size // length, 2, 2, q)
        vr = xr.reshape(shp)
        vi = xi.reshape(shp)
        # BF1
        a0r = vr[..., 0, :, :] + vr[..., 1, :, :]
        a0i = vi[..., 0, :, :] + vi[..., 1, :, :]
        a1r = vr[..., 0, :, :] - vr[..., 1, :, :]
        a1i = vi[..., 0, :, :] - vi[..., 1, :, :]
        # -j on n1 = 1, n2 = 1
        t_r = a1i[..., 1, :].copy()
        t_i = -a1r[..., 1, :]
        a1r[..., 1, :] = t_r
        a1i[..., 1, :] = t_i
        # BF2
        outr = np.empty(shp, dtype=I64)
        outi = np.empty(shp, dtype=I64)
        for n1, (br, bi) in enumerate(((a0r, a0i), (a1r, a1i))):
            outr[..., n1, 0, :] = br[..., 0, :] + br[..., 1, :]
            outi[..., n1, 0, :] = bi[..., 0, :] + bi[..., 1, :]
            outr[..., n1, 1, :] = br[..., 0, :] - br[..., 1, :]
            outi[..., n1, 1, :] = bi[..., 0, :] - bi[..., 1, :]
        outr = _scale(outr, width)
        outi = _scale(outi, width)
        wr, wi = _twiddles(length, False)
        outr, outi = _tw(outr, outi, wr, wi, width)
        xr = outr.reshape(lead + (size,))
        xi = outi.reshape(lead + (size,))
        length //= 4
    if length == 2:
        shp = lead + (size // 2, 2)
        vr = xr.reshape(shp)
        vi = xi.reshape(shp)
        outr = np.stack((vr[..., 0] + vr[..., 1], vr[..., 0] - vr[..., 1]), axis=-1)
        outi = np.stack((vi[..., 0] + vi[..., 1], vi[..., 0] - vi[..., 1]), axis=-1)
        xr = sat(outr, width).reshape(lead + (size,))
        xi = sat(outi, width).reshape(lead + (size,))
    return xr, xi


def idft(xr, xi, width=18):
    """Fixed-point IDFT along the last axis, bit-reversed in, natural out."""
    xr = np.array(xr, dtype=I64)
    xi = np.array(xi, dtype=I64)
    lead = xr.shape[:-1]
    size = xr.shape[-1]
    nlog = size.bit_length() - 1
    if nlog % 2:
        shp = lead + (size // 2, 2)
        vr = xr.reshape(shp)
        vi = xi.reshape(shp)
        outr = np.stack((vr[..., 0] + vr[..., 1], vr[..., 0] - vr[..., 1]), axis=-1)
        outi = np.stack((vi[..., 0] + vi[..., 1], vi[..., 0] - vi[..., 1]), axis=-1)
        xr = _scale(outr, width).reshape(lead + (size,))
        xi = _scale(outi, width).reshape(lead + (size,))
        length = 8
    else:
        length = 4
    while length <= size:
        q = length // 4
        shp = lead + (size // length, 2, 2, q)
        wr, wi = _twiddles(length, True)
        vr, vi = _tw(xr.reshape(shp), xi.reshape(shp), wr, wi, width)
        # BF2 on each half
        cr = np.empty(shp, dtype=I64)
        ci = np.empty(shp, dtype=I64)
        cr[..., 0, :] = vr[..., 0, :] + vr[..., 1, :]
        ci[..., 0, :] = vi[..., 0, :] + vi[..., 1, :]
        cr[..., 1, :] = vr[..., 0, :] - vr[..., 1, :]
        ci[..., 1, :] = vi[..., 0, :] - vi[..., 1, :]
        # +j on k1 = 1, n2 = 1
        t_r = -ci[..., 1, 1, :]
        t_i = cr[..., 1, 1, :].copy()
        cr[..., 1, 1, :] = t_r
        ci[..., 1, 1, :] = t_i
        # BF1
        outr = np.empty(shp, dtype=I64)
        outi = np.empty(shp, dtype=I64)
        outr[..., 0, :, :] = cr[..., 0, :, :] + cr[..., 1, :, :]
        outi[..., 0, :, :] = ci[..., 0, :, :] + ci[..., 1, :, :]
        outr[..., 1, :, :] = cr[..., 0, :, :] - cr[..., 1, :, :]
        outi[..., 1, :, :] = ci[..., 0, :, :] - ci[..., 1, :, :]
        xr = _scale(outr, width).reshape(lead + (size,))
        xi = _scale(outi, width).reshape(lead + (size,))
        length *= 4
    return xr, xi


def bitrev_perm(size):
    nlog = size.bit_length() - 1
    return np.array([A.bitrev(p, nlog) for p in range(size)], dtype=np.intp)


# Demapper of one user over an array of samples

def demap(y_re, y_im, sb_re, sb_im, ig, b, mod, ncode, pass1):
    """Soft demapper for samples of one user.

    ig and b are F18 tuples, or pairs of arrays that broadcast against the
    samples (one scalar set per row). Returns a dict of arrays; llr has a
    trailing axis of 2 mb values, I bits then Q bits.
    """
    mb = mod + 1
    y_re = np.asarray(y_re, dtype=I64)
    y_im = np.asarray(y_im, dtype=I64)
    igm = np.asarray(ig[0], dtype=I64)
    ige = np.asarray(ig[1], dtype=I64)
    bm = np.asarray(b[0], dtype=I64)
    be = np.asarray(b[1], dtype=I64)
    if pass1:
        sb_re = np.zeros_like(y_re)
        sb_im = np.zeros_like(y_im)
    xt_re = sat(sb_re + rnd_any(y_re * igm, -ige), 18)
    xt_im = sat(sb_im + rnd_any(y_im * igm, -ige), 18)
    yg_re = sat(rnd(xt_re * A.SQES[mod], 16), 18)
    yg_im = sat(rnd(xt_im * A.SQES[mod], 16), 18)

    sh = np.minimum(63, 11 - be)
    tk = {}
    for k in range(1, mb):
        f = -be - (mb - k)
        # Shifts past 62 leave nothing of a 17-bit mantissa.
        fc = np.minimum(f, 62)
        tk[k] = np.where(f > 62, 0, rnd_any(bm, fc))

    llr = []
    nsat = np.zeros(y_re.shape, dtype=I64)
    xm = []
    xh = []
    for yg in (yg_re, yg_im):
        lam = [sat(rnd(yg * bm, sh), 20)]
        for k in range(1, mb):
            lam.append(sat(tk[k] - np.abs(lam[k - 1]), 20))
        ll = [sat(v, 8) for v in lam]
        for v in lam:
            nsat = nsat + ((v > 127) | (v < -128))
        llr.extend(ll)
        sbk = [np.where(v >= 0, 1, -1) * TANH[np.abs(v)] for v in ll]
        vv = np.full(y_re.shape, 4096, dtype=I64)
        hv = np.ones(y_re.shape, dtype=I64)
        for k in range(mb - 1, 0, -1):
            vv = (1 << (mb - k)) * 4096 - rnd(sbk[k] * vv, 15)
            hv = (1 << (mb - k)) - np.where(ll[k] >= 0, 1, -1) * hv
        xm.append(rnd(sbk[0] * vv, 15))
        xh.append(np.where(ll[0] >= 0, 1, -1) * hv)
    isq_n = A.ISQES_N128[mod] if ncode == 1 else A.ISQES[mod]
    return dict(
        llr=np.stack(llr, axis=-1),
        sat=nsat,
        xt_re=xt_re,
        xt_im=xt_im,
        sbar_re=rnd(xm[0] * A.ISQES[mod], 15),
        sbar_im=rnd(xm[1] * A.ISQES[mod], 15),
        dft_re=rnd(xm[0] * isq_n, 15),
        dft_im=rnd(xm[1] * isq_n, 15),
        rho_term=xm[0] * xh[0] + xm[1] * xh[1],
    )
