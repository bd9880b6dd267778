"""Bit-exact arithmetic of the precoder, vectorized over subcarriers on int64.

Arrays are laid out [subcarrier, antenna, user]. Sums whose products pass 63
bits (the beta step) use Python ints.
"""

import math

import numpy as np

from bzmodel.arith import RECIP_TABLE

from . import fmt as F

NUSR = F.NUSR
MANT_TOP = (1 << 17) - 1
PIVOT_SHIFT = 10
Q_MAX = 7
R_START = -128
ACC_W = 56
BM_MAX = 65535
BE_MAX = 127
BE_MIN = -128
F_MAX = 40
F_MIN = -16

OFF_PAIRS = [(u, v) for u in range(NUSR) for v in range(u + 1, NUSR)]
RECIP = np.array(RECIP_TABLE, dtype=np.int64)


def rsqrt_table():
    """floor(2^25 / sqrt((i + 32.5) 2^11) + 1/2) = floor(2^20 / sqrt(2i + 65) + 1/2), in integers."""
    return [(math.isqrt((1 << 42) // (2 * i + 65)) + 1) // 2 for i in range(96)]


RSQRT_TABLE = rsqrt_table()


# Operators on int64 arrays

def i64(x):
    return np.asarray(x, dtype=np.int64)


def bitlen(x):
    x = i64(x)
    _, e = np.frexp(x.astype(np.float64))
    e = e.astype(np.int64)
    # the float can round up to the next power of two above 2^53
    over = (x >> np.clip(e - 1, 0, 63)) == 0
    return np.where(x > 0, e - (over & (e > 0)), 0)


def rnd(x, f):
    x = i64(x)
    f = i64(f)
    pos = np.clip(f, 1, 62)
    right = (x + (np.int64(1) << (pos - 1))) >> pos
    left = x << np.clip(-f, 0, 62)
    return np.where(f > 0, right, left)


def fl(x, f):
    x = i64(x)
    f = i64(f)
    return np.where(f > 0, x >> np.clip(f, 0, 63), x << np.clip(-f, 0, 62))


def sat(x, w):
    return np.clip(i64(x), -(1 << (w - 1)), (1 << (w - 1)) - 1)


def norm(x, e):
    x = i64(x)
    p = bitlen(x) - 17
    zero = x == 0
    return np.where(zero, 0, fl(x, p)), np.where(zero, 0, i64(e) + p)


def recip(m, e):
    """The detector's reciprocal on arrays of positive F18 mantissas."""
    i = (i64(m) >> 9) & 0x7F
    y0 = RECIP[i]
    t = m * y0
    c = fl((np.int64(1) << 34) - t, 17)
    y1 = fl(y0 * c, 16)
    return norm(y1, -33 - i64(e))


def cmul(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br


def cmulc(ar, ai, br, bi):
    """a * conj(b)."""
    return ar * br + ai * bi, ai * br - ar * bi


def active_array(mask, count):
    """[count, 8] bool from one mask or a mask per subcarrier."""
    masks = np.broadcast_to(i64(mask), (count,))
    return ((masks[:, None] >> np.arange(NUSR)) & 1).astype(bool)


# Regularized Gram matrix and its exponent

def gram(h_re, h_im, mask, alpha):
    """cd [K, 8], co [K, 28] re/im and s [K] from h [K, 64, 8]."""
    h_re = i64(h_re)
    h_im = i64(h_im)
    count = h_re.shape[0]
    act = active_array(mask, count)
    # C4[u][v] = 4 sum_a h[a][u] conj(h[a][v])
    ht_re = np.swapaxes(h_re, 1, 2)
    ht_im = np.swapaxes(h_im, 1, 2)
    c_re = 4 * (ht_re @ h_re + ht_im @ h_im)
    c_im = 4 * (ht_im @ h_re - ht_re @ h_im)
    diag = np.diagonal(c_re, axis1=1, axis2=2) + int(alpha)
    top = np.where(act, diag, 0).max(axis=1)
    s = np.maximum(0, bitlen(top) - 17)
    cd = np.where(act, np.minimum(rnd(diag, s[:, None]), MANT_TOP), MANT_TOP)
    us = np.array([p[0] for p in OFF_PAIRS])
    vs = np.array([p[1] for p in OFF_PAIRS])
    both = act[:, us] & act[:, vs]
    co_re = np.where(both, sat(rnd(c_re[:, us, vs], s[:, None]), 18), 0)
    co_im = np.where(both, sat(rnd(c_im[:, us, vs], s[:, None]), 18), 0)
    return dict(cd=cd, co_re=co_re, co_im=co_im, s=s, c4_re=c_re, c4_im=c_im, act=act)


def full_matrix(cd, co_re, co_im):
    """Full Hermitian (re, im) [K, 8, 8] from the diagonal and the upper off-diagonals."""
    count = cd.shape[0]
    m_re = np.zeros((count, NUSR, NUSR), dtype=np.int64)
    m_im = np.zeros((count, NUSR, NUSR), dtype=np.int64)
    for u in range(NUSR):
        m_re[:, u, u] = cd[:, u]
    for o, (u, v) in enumerate(OFF_PAIRS):
        m_re[:, u, v] = co_re[:, o]
        m_im[:, u, v] = co_im[:, o]
        m_re[:, v, u] = co_re[:, o]
        m_im[:, v, u] = -co_im[:, o]
    return m_re, m_im


# Inverse

def inverse(cd, co_re, co_im, s, mask):
    """A = C^-1 per subcarrier: Am (full Hermitian), ea, clamp events and every intermediate."""
    cd = i64(cd)
    co_re = i64(co_re)
    co_im = i64(co_im)
    count = cd.shape[0]
    act = active_array(mask, count)

    # equilibration
    amax = np.where(act, cd, 0).max(axis=1)
    q = np.where(act, np.minimum(Q_MAX, fl(bitlen(amax)[:, None] - bitlen(cd), 1)), 0)
    c_re, c_im = full_matrix(cd, co_re, co_im)
    b_re = np.zeros_like(c_re)
    b_im = np.zeros_like(c_im)
    for u in range(NUSR):
        b_re[:, u, u] = cd[:, u] << (2 * q[:, u])
    for u, v in OFF_PAIRS:
        shift = q[:, u] + q[:, v]
        b_re[:, u, v] = sat(co_re[:, OFF_PAIRS.index((u, v))] << shift, 18)
        b_im[:, u, v] = sat(co_im[:, OFF_PAIRS.index((u, v))] << shift, 18)
        b_re[:, v, u] = b_re[:, u, v]
        b_im[:, v, u] = -b_im[:, u, v]
    pfloor = np.maximum(1, fl(amax, PIVOT_SHIFT))

    # LDL^H
    uu_re = np.zeros_like(b_re)
    uu_im = np.zeros_like(b_re)
    l_re = np.zeros_like(b_re)
    l_im = np.zeros_like(b_re)
    d = np.zeros((count, NUSR), dtype=np.int64)
    ym = np.zeros_like(d)
    ye = np.zeros_like(d)
    clamp = np.zeros((count, NUSR), dtype=bool)
    for j in range(NUSR):
        acc = b_re[:, j, j] << 12
        for k in range(j):
            acc = acc - cmulc(uu_re[:, j, k], uu_im[:, j, k], l_re[:, j, k], l_im[:, j, k])[0]
        dt = rnd(acc, 12)
        d[:, j] = np.minimum(np.maximum(dt, pfloor), MANT_TOP)
        clamp[:, j] = (dt < pfloor) & act[:, j]
        m, e = norm(d[:, j], 0)
        ym[:, j], ye[:, j] = recip(m, e)
        for i in range(j + 1, NUSR):
            acc_re = b_re[:, i, j] << 12
            acc_im = b_im[:, i, j] << 12
            for k in range(j):
                pr, pi = cmulc(uu_re[:, i, k], uu_im[:, i, k], l_re[:, j, k], l_im[:, j, k])
                acc_re = acc_re - pr
                acc_im = acc_im - pi
            uu_re[:, i, j] = sat(rnd(acc_re, 12), 18)
            uu_im[:, i, j] = sat(rnd(acc_im, 12), 18)
            l_re[:, i, j] = sat(rnd(uu_re[:, i, j] * ym[:, j], -ye[:, j] - 12), 18)
            l_im[:, i, j] = sat(rnd(uu_im[:, i, j] * ym[:, j], -ye[:, j] - 12), 18)

    # inverse of the unit triangle
    mi_re = np.zeros_like(b_re)
    mi_im = np.zeros_like(b_re)
    for u in range(NUSR):
        mi_re[:, u, u] = 4096
        for j in range(u + 1, NUSR):
            acc_re = np.zeros(count, dtype=np.int64)
            acc_im = np.zeros(count, dtype=np.int64)
            for k in range(u, j):
                pr, pi = cmul(l_re[:, j, k], l_im[:, j, k], mi_re[:, k, u], mi_im[:, k, u])
                acc_re = acc_re - pr
                acc_im = acc_im - pi
            mi_re[:, j, u] = sat(rnd(acc_re, 12), 18)
            mi_im[:, j, u] = sat(rnd(acc_im, 12), 18)

    # scaled rows of D^-1 L^-1
    big_e = ye.max(axis=1)
    b2_re = np.zeros_like(b_re)
    b2_im = np.zeros_like(b_re)
    for k in range(NUSR):
        shift = 17 + big_e - ye[:, k]
        for j in range(k + 1):
            b2_re[:, k, j] = sat(rnd(mi_re[:, k, j] * ym[:, k], shift), 18)
            b2_im[:, k, j] = sat(rnd(mi_im[:, k, j] * ym[:, k], shift), 18)

    # X = Mi^H b, then undo the equilibration
    y_re = np.zeros_like(b_re)
    y_im = np.zeros_like(b_re)
    for i in range(NUSR):
        for j in range(i, NUSR):
            acc_re = np.zeros(count, dtype=np.int64)
            acc_im = np.zeros(count, dtype=np.int64)
            for k in range(j, NUSR):
                pr, pi = cmul(mi_re[:, k, i], -mi_im[:, k, i], b2_re[:, k, j], b2_im[:, k, j])
                acc_re = acc_re + pr
                acc_im = acc_im + pi
            if i == j:
                acc_im = np.zeros(count, dtype=np.int64)
            shift = q[:, i] + q[:, j]
            y_re[:, i, j] = acc_re << shift
            y_im[:, i, j] = acc_im << shift

    # block exponent of the inverse
    ydiag = np.diagonal(y_re, axis1=1, axis2=2)
    ymax = np.where(act, ydiag, 0).max(axis=1)
    f = np.maximum(0, bitlen(ymax) - 17)
    am_re = np.zeros_like(b_re)
    am_im = np.zeros_like(b_re)
    for i in range(NUSR):
        for j in range(i, NUSR):
            both = act[:, i] & act[:, j]
            am_re[:, i, j] = np.where(both, sat(rnd(y_re[:, i, j], f), 18), 0)
            am_im[:, i, j] = np.where(both, sat(rnd(y_im[:, i, j], f), 18), 0)
            am_re[:, j, i] = am_re[:, i, j]
            am_im[:, j, i] = -am_im[:, i, j]
    ea = i64(s) + 5 - big_e - f
    return dict(am_re=am_re, am_im=am_im, ea=ea, clamp=clamp, q=q, b_re=b_re, b_im=b_im, floor=pfloor, d=d,
                ym=ym, ye=ye, l_re=l_re, l_im=l_im, mi_re=mi_re, mi_im=mi_im, big_e=big_e, b2_re=b2_re,
                b2_im=b2_im, y_re=y_re, y_im=y_im, f=f, act=act)


def am_packed(am_re, am_im):
    """Diagonal [K, 8] and upper off-diagonals [K, 28] re/im of Am."""
    us = np.array([p[0] for p in OFF_PAIRS])
    vs = np.array([p[1] for p in OFF_PAIRS])
    return np.diagonal(am_re, axis1=1, axis2=2).copy(), am_re[:, us, vs], am_im[:, us, vs]


# Power pass

def row_powers(h_re, h_im, am_re, am_im, ea):
    """pw [K, 64] and t [K]: sum_u |W[a][u]|^2 = pw 2^t."""
    # w[a][u] = sum_v conj(h[a][v]) Am[v][u]
    w_re = h_re @ am_re + h_im @ am_im
    w_im = h_re @ am_im - h_im @ am_re
    sw = np.maximum(0, fl(ea - 16, 1))
    w18_re = sat(rnd(w_re, sw[:, None, None]), 18)
    w18_im = sat(rnd(w_im, sw[:, None, None]), 18)
    pw = (w18_re * w18_re + w18_im * w18_im).sum(axis=2)
    t = 2 * sw - 2 * i64(ea)
    return pw, t


def accumulate(pw, t):
    """Running exponent R and 56-bit accumulators over the subcarriers in order."""
    acc = np.zeros(pw.shape[1], dtype=np.int64)
    r = R_START
    for k in range(pw.shape[0]):
        tk = int(t[k])
        r_new = max(r, tk)
        acc = (acc >> min(63, r_new - r)) + ((pw[k] << 8) >> min(63, r_new - tk))
        r = r_new
    assert acc.max() < (1 << ACC_W)
    return [int(a) for a in acc], r


# Beta step

def _bitlen(x):
    return x.bit_length() if x > 0 else 0


def _fl(x, f):
    return x >> f if f > 0 else x << (-f)


def limiting_antenna(acc, limits):
    c = 0
    for a in range(1, len(acc)):
        if acc[a] * limits[c] > acc[c] * limits[a]:
            c = a
    return c


def rsqrt(xp, ex):
    """y1 ~ 2^25 / sqrt(mx) with Xp 2^ex = mx 2^(2 ev)."""
    p = _bitlen(xp) - 18
    if (ex + p) % 2:
        p += 1
    mx = _fl(xp, p)
    ev = (ex + p) // 2
    i = (mx >> 11) - 32
    y0 = RSQRT_TABLE[i]
    t0 = (y0 * y0) >> 17
    c0 = (3 * (1 << 33) - mx * t0) >> 18
    y1 = (y0 * c0) >> 16
    return dict(mx=mx, ev=ev, index=i, y0=y0, t0=t0, c0=c0, y1=y1)


def beta_passes(bm, be, acc, limit, r, nlog):
    z = 2 * be + r + 2 - nlog
    lhs = bm * bm * acc
    if z >= 0:
        return lhs << z <= limit
    return lhs <= limit << (-z)


def beta_step(acc, r, limits, nlog):
    """bm, be, limiting antenna c and the step-down count from the accumulators and the committed table."""
    c = limiting_antenna(acc, limits)
    if acc[c] == 0:
        return dict(bm=BM_MAX, be=BE_MAX, c=0, steps=0, raw=None)
    xp = limits[c] * acc[c]
    ex = r + 2 - nlog
    root = rsqrt(xp, ex)
    bb = limits[c] * root["y1"]
    shift = _bitlen(bb) - 16
    bm = _fl(bb, shift)
    be = shift - 25 - root["ev"]
    if be > BE_MAX:
        bm, be = BM_MAX, BE_MAX
    elif be < BE_MIN:
        bm, be = 0, BE_MIN
    raw = (bm, be)
    steps = 0
    while not all(beta_passes(bm, be, acc[a], limits[a], r, nlog) for a in range(len(acc))):
        steps += 1
        bm -= 1
        if bm < (1 << 15):
            bm, be = BM_MAX, be - 1
    return dict(bm=bm, be=be, c=c, steps=steps, raw=raw, root=root, xp=xp, ex=ex)


def beta_value(bm, be):
    return bm * 2.0 ** be


# Symbols and antennas

def symbols(am_re, am_im, ea, bm, be, s_re, s_im, mask):
    """u18 [K, 8] re/im and F [K] from the symbols s [K, 8]."""
    act = active_array(mask, s_re.shape[0])
    s_re = np.where(act, i64(s_re), 0)
    s_im = np.where(act, i64(s_im), 0)
    sb_re = rnd(bm * s_re, 15)
    sb_im = rnd(bm * s_im, 15)
    v_re = (am_re @ sb_re[:, :, None] - am_im @ sb_im[:, :, None])[:, :, 0]
    v_im = (am_re @ sb_im[:, :, None] + am_im @ sb_re[:, :, None])[:, :, 0]
    vmax = np.maximum(np.abs(v_re).max(axis=1), np.abs(v_im).max(axis=1))
    g = np.maximum(0, bitlen(vmax) - 17)
    u18_re = sat(rnd(v_re, g[:, None]), 18)
    u18_im = sat(rnd(v_im, g[:, None]), 18)
    shift = np.minimum(F_MAX, np.maximum(F_MIN, i64(ea) - be - 15 - g))
    return dict(sb_re=sb_re, sb_im=sb_im, v_re=v_re, v_im=v_im, g=g, u18_re=u18_re, u18_im=u18_im, shift=shift)


def antennas(h_re, h_im, u18_re, u18_im, shift):
    """x [K, 64] re/im and the saturated part count."""
    # xs[a] = sum_u conj(h[a][u]) u18[u]
    xs_re = (h_re @ u18_re[:, :, None] + h_im @ u18_im[:, :, None])[:, :, 0]
    xs_im = (h_re @ u18_im[:, :, None] - h_im @ u18_re[:, :, None])[:, :, 0]
    r_re = rnd(xs_re, shift[:, None])
    r_im = rnd(xs_im, shift[:, None])
    x_re = sat(r_re, F.OUT_W)
    x_im = sat(r_im, F.OUT_W)
    saturated = int((x_re != r_re).sum() + (x_im != r_im).sum())
    return x_re, x_im, saturated


# One slot

def layout(h_re, h_im):
    """[K, 64, 8] from the stream layout [64, 8, N]."""
    return np.ascontiguousarray(np.transpose(i64(h_re), (2, 0, 1))), np.ascontiguousarray(
        np.transpose(i64(h_im), (2, 0, 1)))


class Slot:
    """Preparation of one slot and the precoding of its blocks."""

    def __init__(self, desc, h_re, h_im, limits):
        self.desc = desc
        self.h_re, self.h_im = layout(h_re, h_im)
        self.limits = list(limits)
        self.gram = gram(self.h_re, self.h_im, desc.mask, desc.alpha)
        g = self.gram
        self.inv = inverse(g["cd"], g["co_re"], g["co_im"], g["s"], desc.mask)
        self.clamps = int(self.inv["clamp"].sum())
        self.pw, self.t = row_powers(self.h_re, self.h_im, self.inv["am_re"], self.inv["am_im"], self.inv["ea"])
        self.acc, self.r = accumulate(self.pw, self.t)
        self.beta = beta_step(self.acc, self.r, self.limits, desc.nlog)

    @property
    def bm(self):
        return self.beta["bm"]

    @property
    def be(self):
        return self.beta["be"]

    def block(self, s_re, s_im):
        """x [N, 64] re/im and the saturations of one block from s [N, 8]."""
        inv = self.inv
        sym = symbols(inv["am_re"], inv["am_im"], inv["ea"], self.bm, self.be, s_re, s_im, self.desc.mask)
        return antennas(self.h_re, self.h_im, sym["u18_re"], sym["u18_im"], sym["shift"])

    def power_bound_holds(self):
        return all(beta_passes(self.bm, self.be, self.acc[a], self.limits[a], self.r, self.desc.nlog)
                   for a in range(F.NANT))

    def p_float(self):
        """p[a] = acc 2^(R - 8 - n) as floats."""
        return np.array([a * 2.0 ** (self.r - 8 - self.desc.nlog) for a in self.acc])


def inverse_error_ratios(cd, co_re, co_im, inv):
    """Per subcarrier, max |(C A - I)[i][j]| over the active users divided by two bounds.

    The first is the bound without the equilibration, ``2^-9 dmax/dmin +
    2^-11``, which an earlier draft of the design gave. The second is the
    design's bound, which carries the factorization's error back through the
    equilibration and adds half an LSB of Am on each part of column j::

        2^(q[j] - q[i]) (2^-8 dmax/dmin + 2^-11) + 2^(E+f-7) sum_v |Cn[i][v]|

    Subcarriers without an active user give 0.
    """
    c_re, c_im = full_matrix(i64(cd), i64(co_re), i64(co_im))
    act = inv["act"]
    scale = 2.0 ** (inv["big_e"] + inv["f"] - 7)
    cf = c_re + 1j * c_im
    af = inv["am_re"] + 1j * inv["am_im"]
    count = cd.shape[0]
    spec = np.zeros(count)
    aware = np.zeros(count)
    for k in range(count):
        idx = np.flatnonzero(act[k])
        if idx.size == 0:
            continue
        ck = cf[k][np.ix_(idx, idx)]
        err = np.abs(ck @ af[k][np.ix_(idx, idx)] * scale[k] - np.eye(idx.size))
        dk = inv["d"][k, idx]
        base = 2.0 ** -9 * dk.max() / dk.min() + 2.0 ** -11
        q = inv["q"][k, idx].astype(float)
        factor = 2.0 ** -8 * dk.max() / dk.min() + 2.0 ** -11
        wide = 2.0 ** (q[None, :] - q[:, None]) * factor + np.abs(ck).sum(axis=1)[:, None] * scale[k]
        spec[k] = err.max() / base
        aware[k] = (err / wide).max()
    return spec, aware
