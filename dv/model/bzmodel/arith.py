"""Bit-exact arithmetic of the design specification on Python ints."""

import math

NUSR = 8
NOFF = 28
MANT_W = 18
G_W = 1156
INACTIVE_DIAG = 16384
PIVOT_SHIFT = 10
S_MAX = 15
G_TOP = 16
Z_OFFSET = 1
Q_MAX = 7
GAMMA_MIN = 128
RHO_MAX = 64881
B_EXP_MAX = -3

BCONST = [(65536, -13), (104858, -16), (99864, -18), (98690, -20)]
SQES = [11585, 25905, 53090, 106807]
ISQES = [92682, 41449, 20225, 10053]
ISQES_N128 = [65536, 29309, 14301, 7109]
RHOK = [65536, 13107, 3121, 771]
SQRT2_F = (92682, -16)
NCODE_OF_N = {64: 0, 128: 1, 256: 2}
N_OF_NCODE = [64, 128, 256]


# Basic operators

def rnd(x, f):
    if f > 0:
        return (x + (1 << (f - 1))) >> f
    return x << (-f)


def fl(x, f):
    if f > 0:
        return x >> f
    return x << (-f)


def sat(x, w):
    hi = (1 << (w - 1)) - 1
    lo = -(1 << (w - 1))
    return hi if x > hi else lo if x < lo else x


def usat(x, w):
    hi = (1 << w) - 1
    return hi if x > hi else 0 if x < 0 else x


def bitlen(x):
    return x.bit_length() if x > 0 else 0


def rnd_real(x):
    """Round half up of a float, used only for constant tables."""
    return int(math.floor(x + 0.5))


# Complex helpers

def cadd(a, b):
    return (a[0] + b[0], a[1] + b[1])


def csub(a, b):
    return (a[0] - b[0], a[1] - b[1])


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cconj(a):
    return (a[0], -a[1])


def crnd(a, f):
    return (rnd(a[0], f), rnd(a[1], f))


def csat(a, w):
    return (sat(a[0], w), sat(a[1], w))


def cscale(a, k):
    return (a[0] * k, a[1] * k)


# F18 scalar floats

def norm(x, e):
    if x == 0:
        return (0, 0)
    p = bitlen(x) - 17
    return (fl(x, p), e + p)


def fmul(a, b):
    return norm(a[0] * b[0], a[1] + b[1])


RECIP_TABLE = [rnd_real(2.0 ** 33 / (2 ** 16 + 512 * i + 256)) for i in range(128)]


def recip(a):
    m, e = a
    if m <= 0:
        raise ValueError("recip of a non-positive mantissa")
    i = (m >> 9) & 0x7F
    y0 = RECIP_TABLE[i]
    t = m * y0
    c = fl((1 << 34) - t, 17)
    y1 = fl(y0 * c, 16)
    return norm(y1, -33 - e)


def fval(a):
    return a[0] * 2.0 ** a[1]


# G buffer word and complex vectors

def off_index(u, v):
    """Off-diagonal index o of (u, v), u < v, in row order."""
    return u * 7 - u * (u - 1) // 2 + (v - u - 1)


OFF_PAIRS = [(u, v) for u in range(NUSR) for v in range(u + 1, NUSR)]


def _field(x, w):
    return x & ((1 << w) - 1)


def _signed(x, w):
    x &= (1 << w) - 1
    return x - (1 << w) if x >> (w - 1) else x


def pack_g(gd, go, s):
    word = 0
    for u in range(NUSR):
        word |= _field(gd[u], MANT_W) << (MANT_W * u)
    for o in range(NOFF):
        re, im = go[o]
        base = NUSR * MANT_W + 2 * MANT_W * o
        word |= _field(re, MANT_W) << base
        word |= _field(im, MANT_W) << (base + MANT_W)
    word |= _field(s, 4) << (G_W - 4)
    return word


def unpack_g(word):
    gd = [_signed(word >> (MANT_W * u), MANT_W) for u in range(NUSR)]
    go = []
    for o in range(NOFF):
        base = NUSR * MANT_W + 2 * MANT_W * o
        go.append((_signed(word >> base, MANT_W), _signed(word >> (base + MANT_W), MANT_W)))
    s = (word >> (G_W - 4)) & 0xF
    return gd, go, s


def pack_cvec(vals, w=18):
    word = 0
    for i, (re, im) in enumerate(vals):
        word |= _field(re, w) << (2 * w * i)
        word |= _field(im, w) << (2 * w * i + w)
    return word


def unpack_cvec(word, n, w=18):
    return [(_signed(word >> (2 * w * i), w), _signed(word >> (2 * w * i + w), w)) for i in range(n)]


# Front end

def gram_and_mf(h, y, mask):
    """G, z and block exponent of one subcarrier.

    h[a][u] and y[a] are complex ints for the 64 antennas. Returns exact G
    (8x8 complex, full Hermitian), exact z and the mantissas (gd, go, zm, s).
    """
    nant = len(y)
    g = [[(0, 0)] * NUSR for _ in range(NUSR)]
    for u in range(NUSR):
        for v in range(u, NUSR):
            acc = (0, 0)
            for a in range(nant):
                acc = cadd(acc, cmul(cconj(h[a][u]), h[a][v]))
            g[u][v] = acc
            g[v][u] = cconj(acc)
    z = []
    for u in range(NUSR):
        acc = (0, 0)
        for a in range(nant):
            acc = cadd(acc, cmul(cconj(h[a][u]), y[a]))
        z.append(acc)
    s = block_exponent([g[u][u][0] for u in range(NUSR)], mask)
    gd = [sat(rnd(g[u][u][0], s), 18) for u in range(NUSR)]
    go = [csat(crnd(g[u][v], s), 18) for (u, v) in OFF_PAIRS]
    zm = [csat(crnd(z[u], s + Z_OFFSET), 18) for u in range(NUSR)]
    return g, z, gd, go, zm, s


def block_exponent(gdiag, mask):
    top = 0
    for u in range(NUSR):
        if (mask >> u) & 1:
            top = max(top, gdiag[u])
    return min(S_MAX, max(0, bitlen(top) - G_TOP))


# Subcarrier solver

def _active(mask):
    if isinstance(mask, int):
        return [bool((mask >> u) & 1) for u in range(NUSR)]
    return [bool(m) for m in mask]


def solve_subcarrier(gd, go, s, zm, xb, lu, mask, erase, pass1, detail=False):
    act = _active(mask)

    # masking
    zmm = [zm[u] if (act[u] and not erase) else (0, 0) for u in range(NUSR)]
    gmat = [[(0, 0)] * NUSR for _ in range(NUSR)]
    for u in range(NUSR):
        if act[u]:
            gmat[u][u] = (gd[u], 0)
    for o, (u, v) in enumerate(OFF_PAIRS):
        if act[u] and act[v]:
            gmat[u][v] = tuple(go[o])
            gmat[v][u] = cconj(go[o])

    # loaded matrix and equilibration
    lm = [usat(rnd(lu[u], s + 2), 17) for u in range(NUSR)]
    adiag = [min(gd[u] + lm[u], (1 << 17) - 1) if act[u] else INACTIVE_DIAG for u in range(NUSR)]
    amax = max(adiag)
    q = [min(Q_MAX, fl(bitlen(amax) - bitlen(adiag[u]), 1)) for u in range(NUSR)]
    amat = [[(0, 0)] * NUSR for _ in range(NUSR)]
    for u in range(NUSR):
        amat[u][u] = (adiag[u] << (2 * q[u]) if adiag[u] > 0 else adiag[u], 0)
        for v in range(u + 1, NUSR):
            if act[u] and act[v]:
                amat[u][v] = csat(cscale(gmat[u][v], 1 << (q[u] + q[v])), 18)
                amat[v][u] = cconj(amat[u][v])

    # residual
    if pass1:
        r = [csat(cscale(zmm[u], 1 << q[u]), 18) for u in range(NUSR)]
    else:
        r = []
        for u in range(NUSR):
            acc = (zmm[u][0] << 15, zmm[u][1] << 15)
            for v in range(NUSR):
                acc = csub(acc, cmul(gmat[u][v], xb[v]))
            r.append(csat(crnd(acc, 15 - q[u]), 18))

    # pivot floor
    pfloor = max(1, fl(amax, PIVOT_SHIFT))

    # LDL^H
    uu = [[(0, 0)] * NUSR for _ in range(NUSR)]
    lmat = [[(0, 0)] * NUSR for _ in range(NUSR)]
    d = [0] * NUSR
    ym = [0] * NUSR
    ye = [0] * NUSR
    pivot = [False] * NUSR
    dts = [0] * NUSR
    for j in range(NUSR):
        acc = amat[j][j][0] << 12
        for k in range(j):
            acc -= cmul(uu[j][k], cconj(lmat[j][k]))[0]
        dt = rnd(acc, 12)
        dts[j] = dt
        d[j] = min(max(dt, pfloor), (1 << 17) - 1)
        pivot[j] = dt < pfloor and act[j] and not erase
        ym[j], ye[j] = recip(norm(d[j], 0))
        for i in range(j + 1, NUSR):
            acc = (amat[i][j][0] << 12, amat[i][j][1] << 12)
            for k in range(j):
                acc = csub(acc, cmul(uu[i][k], cconj(lmat[j][k])))
            uu[i][j] = csat(crnd(acc, 12), 18)
            lmat[i][j] = csat(crnd(cscale(uu[i][j], ym[j]), -ye[j] - 12), 18)

    # forward substitution
    w = [(0, 0)] * NUSR
    for i in range(NUSR):
        acc = (r[i][0] << 12, r[i][1] << 12)
        for k in range(i):
            acc = csub(acc, cmul(lmat[i][k], w[k]))
        w[i] = csat(crnd(acc, 12), 18)

    # diagonal scaling
    vv = [csat(crnd(cscale(w[i], ym[i]), -ye[i] - 15), 18) for i in range(NUSR)]

    # back substitution and unscaling
    es = [(0, 0)] * NUSR
    for i in range(NUSR - 1, -1, -1):
        acc = (vv[i][0] << 12, vv[i][1] << 12)
        for j in range(i + 1, NUSR):
            acc = csub(acc, cmul(cconj(lmat[j][i]), es[j]))
        es[i] = csat(crnd(acc, 12), 18)
    e = [csat(cscale(es[u], 1 << q[u]), 18) if act[u] else (0, 0) for u in range(NUSR)]

    # gamma terms
    t = [0] * NUSR
    for u in range(NUSR):
        mi = [(0, 0)] * NUSR
        mi[u] = (4096, 0)
        acc_t = 0
        for j in range(u, NUSR):
            if j > u:
                acc = (0, 0)
                for k in range(u, j):
                    acc = csub(acc, cmul(lmat[j][k], mi[k]))
                mi[j] = csat(crnd(acc, 12), 18)
                msq = usat(rnd(mi[j][0] ** 2 + mi[j][1] ** 2, 12), 17)
            else:
                msq = 4096
            a = usat(rnd(lm[u] * ym[j], -ye[j] - 12 - 2 * q[u]), 17)
            acc_t += a * msq
        t[u] = usat(rnd(acc_t, 7), 18) if (act[u] and not erase) else 0

    out = dict(e=e, t=t, pivot=pivot)
    if detail:
        out.update(r=r, lm=lm, q=q, a=amat, floor=pfloor, d=d, dt=dts, l=lmat, uu=uu,
                   ym=ym, ye=ye, w=w, v=vv, es=es)
    return out


# Per-pass scalars

def one_minus_rho2(rho):
    return (1 << 16) - rnd(rho * rho, 16)


def loading(noise_var, rho, pass1):
    if pass1:
        return noise_var
    q = one_minus_rho2(rho)
    m, e = recip(norm(q, -16))
    return usat(rnd(noise_var * m, -e), 24)


def gamma_from_sum(tsum, nlog):
    return max(GAMMA_MIN, (1 << 17) - rnd(tsum, nlog))


def ig_from_gamma(gm, ncode):
    ig = recip(norm(gm, -17))
    if ncode == 1:
        ig = fmul(ig, SQRT2_F)
    return ig


def b_from(gm, rho, mod):
    q = one_minus_rho2(rho)
    gc = max(1, (1 << 17) - gm)
    dn = norm(q * gc, -33)
    is2 = fmul(norm(gm, -17), recip(dn))
    b = fmul(is2, BCONST[mod])
    if b[1] > B_EXP_MAX:
        b = (131071, B_EXP_MAX)
    return b


# Transforms

def bitrev(x, nbits):
    return int(format(x, "0{}b".format(nbits))[::-1], 2) if nbits else 0


def _nlog(n):
    """Accepts either N (64, 128, 256) or log2 N (6, 7, 8)."""
    if n in (64, 128, 256):
        return n.bit_length() - 1
    if n in (6, 7, 8):
        return n
    raise ValueError("unsupported transform size {}".format(n))


def twiddle(length, q):
    ang = 2.0 * math.pi * q / length
    return (rnd_real(math.cos(ang) * 65536.0), rnd_real(-math.sin(ang) * 65536.0))


def tw(x, w, width=18):
    return csat(crnd(cmul(x, w), 16), width)


def _mj(x):
    return (x[1], -x[0])


def _pj(x):
    return (-x[1], x[0])


def _scale(x, width=18):
    return csat(crnd(x, 1), width)


def dft_fixed(x, n, width=18):
    nlog = _nlog(n)
    size = 1 << nlog
    if len(x) != size:
        raise ValueError("dft_fixed expects {} samples".format(size))
    buf = [tuple(v) for v in x]
    length = size
    while length >= 4:
        quarter = length // 4
        half = length // 2
        for base in range(0, size, length):
            for n3 in range(quarter):
                p = [base + n1 * half + n2 * quarter + n3 for n1 in (0, 1) for n2 in (0, 1)]
                x00, x01, x10, x11 = (buf[i] for i in p)
                # BF1
                a00, a10 = cadd(x00, x10), csub(x00, x10)
                a01, a11 = cadd(x01, x11), csub(x01, x11)
                # BF2, -j on the n1 = 1, n2 = 1 element
                a11 = _mj(a11)
                b00, b01 = cadd(a00, a01), csub(a00, a01)
                b10, b11 = cadd(a10, a11), csub(a10, a11)
                for (n1, n2), val in zip(((0, 0), (0, 1), (1, 0), (1, 1)), (b00, b01, b10, b11)):
                    val = _scale(val, width)
                    val = tw(val, twiddle(length, n3 * (n1 + 2 * n2)), width)
                    buf[base + n1 * half + n2 * quarter + n3] = val
        length //= 4
    if length == 2:
        for base in range(0, size, 2):
            a, b = buf[base], buf[base + 1]
            # The last radix-2 stage is stored in the sample width like every other stage.
            buf[base], buf[base + 1] = csat(cadd(a, b), width), csat(csub(a, b), width)
    return buf


def idft_fixed(xr, n, width=18):
    nlog = _nlog(n)
    size = 1 << nlog
    if len(xr) != size:
        raise ValueError("idft_fixed expects {} samples".format(size))
    buf = [tuple(v) for v in xr]
    if nlog % 2:
        for base in range(0, size, 2):
            a, b = buf[base], buf[base + 1]
            buf[base], buf[base + 1] = _scale(cadd(a, b), width), _scale(csub(a, b), width)
        length = 8
    else:
        length = 4
    while length <= size:
        quarter = length // 4
        half = length // 2
        for base in range(0, size, length):
            for n3 in range(quarter):
                vals = {}
                for k1 in (0, 1):
                    for k2 in (0, 1):
                        p = base + k1 * half + k2 * quarter + n3
                        vals[(k1, k2)] = tw(buf[p], cconj(twiddle(length, n3 * (k1 + 2 * k2))), width)
                # BF2 on each half
                c00 = cadd(vals[(0, 0)], vals[(0, 1)])
                c01 = csub(vals[(0, 0)], vals[(0, 1)])
                c10 = cadd(vals[(1, 0)], vals[(1, 1)])
                c11 = _pj(csub(vals[(1, 0)], vals[(1, 1)]))
                # BF1
                out = {
                    (0, 0): cadd(c00, c10),
                    (1, 0): csub(c00, c10),
                    (0, 1): cadd(c01, c11),
                    (1, 1): csub(c01, c11),
                }
                for (k1, k2), val in out.items():
                    buf[base + k1 * half + k2 * quarter + n3] = _scale(val, width)
        length *= 4
    return buf


# Soft demapper

TANH = [rnd_real(math.tanh(a / 8.0) * 32768.0) for a in range(129)]


def _lambdas(ygd, b, mb):
    bm, be = b
    sh = min(63, 11 - be)
    lam = [sat(rnd(ygd * bm, sh), 20)]
    for k in range(1, mb):
        tk = rnd(bm, -be - (mb - k))
        lam.append(sat(tk - abs(lam[k - 1]), 20))
    return lam


def _soft_mean(llr, mb):
    sb = [(1 if l >= 0 else -1) * TANH[abs(l)] for l in llr]
    v = 4096
    for k in range(mb - 1, 0, -1):
        v = (1 << (mb - k)) * 4096 - rnd(sb[k] * v, 15)
    return rnd(sb[0] * v, 15)


def _hard(llr, mb):
    s = [1 if l >= 0 else -1 for l in llr]
    v = 1
    for k in range(mb - 1, 0, -1):
        v = (1 << (mb - k)) - s[k] * v
    return s[0] * v


def demap_sample(y, sb, ig, b, mod, ncode, pass1):
    mb = mod + 1
    if pass1:
        sb = (0, 0)
    igm, ige = ig
    xt = (sat(sb[0] + rnd(y[0] * igm, -ige), 18), sat(sb[1] + rnd(y[1] * igm, -ige), 18))
    yg = (sat(rnd(xt[0] * SQES[mod], 16), 18), sat(rnd(xt[1] * SQES[mod], 16), 18))
    llr = []
    nsat = 0
    xm = []
    xh = []
    for dim in (0, 1):
        lam = _lambdas(yg[dim], b, mb)
        nsat += sum(1 for v in lam if v > 127 or v < -128)
        ll = [sat(v, 8) for v in lam]
        llr.extend(ll)
        xm.append(_soft_mean(ll, mb))
        xh.append(_hard(ll, mb))
    isq_n = ISQES_N128[mod] if ncode == 1 else ISQES[mod]
    sbar = (rnd(xm[0] * ISQES[mod], 15), rnd(xm[1] * ISQES[mod], 15))
    dft_in = (rnd(xm[0] * isq_n, 15), rnd(xm[1] * isq_n, 15))
    rho_term = xm[0] * xh[0] + xm[1] * xh[1]
    return dict(llr=llr, sat=nsat, sbar=sbar, dft_in=dft_in, rho_term=rho_term,
                xt=xt, yg=yg, xm=tuple(xm), xh=tuple(xh))


def rho_from_acc(racc, mod, nlog):
    return min(RHO_MAX, max(0, fl(racc * RHOK[mod], 13 + nlog)))
