"""The vectorized operators must agree exactly with the simple reference path."""

import numpy as np
import pytest

from bzmodel import arith as A
from bzmodel import ru
from bzmodel import vec as V


def test_recip_all_mantissas():
    m = np.arange(1 << 16, 1 << 17, dtype=np.int64)
    for e in (-40, 0, 17):
        ym, ye = V.recip(m, np.full_like(m, e))
        for idx in range(0, m.size, 509):
            assert (int(ym[idx]), int(ye[idx])) == A.recip((int(m[idx]), e))


def test_norm_matches():
    x = np.array([0, 1, 3, 65535, 65536, 131071, 131072, (1 << 40) + 12345], dtype=np.int64)
    m, e = V.norm(x, 3)
    assert [(int(a), int(b)) for a, b in zip(m, e)] == [A.norm(int(v), 3) for v in x]


def test_gram_matches():
    rng = np.random.default_rng(5)
    n = 4
    hr = rng.integers(-2048, 2048, (n, 64, 8))
    hi = rng.integers(-2048, 2048, (n, 64, 8))
    yr = rng.integers(-32768, 32768, (n, 64))
    yi = rng.integers(-32768, 32768, (n, 64))
    for mask in (0xFF, 0x21, 0):
        got = V.gram_and_mf(hr, hi, yr, yi, mask)
        for k in range(n):
            h = [[(int(hr[k, a, u]), int(hi[k, a, u])) for u in range(8)] for a in range(64)]
            y = [(int(yr[k, a]), int(yi[k, a])) for a in range(64)]
            _, _, gd, go, zm, s = A.gram_and_mf(h, y, mask)
            assert s == got["s"][k]
            assert gd == [int(v) for v in got["gd"][k]]
            assert go == [(int(a), int(b)) for a, b in zip(got["go_re"][k], got["go_im"][k])]
            assert zm == [(int(a), int(b)) for a, b in zip(got["zm_re"][k], got["zm_im"][k])]


def test_combiner_scaling_matches_central():
    # exact sums at exponent 0 must give the central build's mantissas
    rng = np.random.default_rng(6)
    n = 8
    hr = rng.integers(-2048, 2048, (n, 64, 8))
    hi = rng.integers(-2048, 2048, (n, 64, 8))
    yr = rng.integers(-32768, 32768, (n, 64))
    yi = rng.integers(-32768, 32768, (n, 64))
    for mask in (0xFF, 0x21):
        central = V.gram_and_mf(hr, hi, yr, yi, mask)
        g_re = sum(ru.partial_gram(hr, hi, r)[0] for r in range(ru.NRU))
        g_im = sum(ru.partial_gram(hr, hi, r)[1] for r in range(ru.NRU))
        z_re = sum(ru.partial_mf(hr, hi, yr, yi, r)[0] for r in range(ru.NRU))
        z_im = sum(ru.partial_mf(hr, hi, yr, yi, r)[1] for r in range(ru.NRU))
        dist = ru.normalize_g(g_re, g_im, 0, mask)
        for key in ("s", "gd", "go_re", "go_im"):
            assert np.array_equal(dist[key], central[key])
        zm_re, zm_im = ru.scale_z(z_re, z_im, 0, dist["s"])
        assert np.array_equal(zm_re, central["zm_re"]) and np.array_equal(zm_im, central["zm_im"])


def _random_inputs(rng, k, hard):
    gd = rng.integers(0, 1 << 17, (k, 8))
    go_re = rng.integers(-(1 << 15), 1 << 15, (k, 28))
    go_im = rng.integers(-(1 << 15), 1 << 15, (k, 28))
    if hard:
        # large off-diagonals and small diagonals drive pivots to the floor
        gd = rng.integers(0, 1 << 12, (k, 8))
        go_re = rng.integers(-(1 << 17), 1 << 17, (k, 28))
    s = rng.integers(0, 16, k)
    zm_re = rng.integers(-(1 << 17), 1 << 17, (k, 8))
    zm_im = rng.integers(-(1 << 17), 1 << 17, (k, 8))
    xb_re = rng.integers(-(1 << 17), 1 << 17, (k, 8))
    xb_im = rng.integers(-(1 << 17), 1 << 17, (k, 8))
    lu = rng.integers(0, 1 << 24, 8)
    if hard:
        lu = rng.integers(0, 64, 8)
    return gd, go_re, go_im, s, zm_re, zm_im, xb_re, xb_im, lu


@pytest.mark.parametrize("case", range(8))
def test_solver_matches(case):
    rng = np.random.default_rng(50 + case)
    k = 24
    hard = case >= 4
    gd, go_re, go_im, s, zm_re, zm_im, xb_re, xb_im, lu = _random_inputs(rng, k, hard)
    mask = [0xFF, 0x5A, 0x01, 0x00][case % 4]
    act = np.array([(mask >> u) & 1 for u in range(8)], dtype=bool)
    clamps = 0
    for pass1 in (True, False):
        for erase in (False, True):
            e_re, e_im, t, piv = V.solve(gd, go_re, go_im, s, zm_re, zm_im, xb_re, xb_im, lu, act, erase, pass1)
            clamps += int(piv.sum())
            for i in range(k):
                ref = A.solve_subcarrier(
                    [int(v) for v in gd[i]],
                    [(int(a), int(b)) for a, b in zip(go_re[i], go_im[i])],
                    int(s[i]),
                    [(int(a), int(b)) for a, b in zip(zm_re[i], zm_im[i])],
                    [(int(a), int(b)) for a, b in zip(xb_re[i], xb_im[i])],
                    [int(v) for v in lu],
                    mask,
                    erase,
                    pass1,
                )
                assert ref["e"] == [(int(a), int(b)) for a, b in zip(e_re[i], e_im[i])]
                assert ref["t"] == [int(v) for v in t[i]]
                assert ref["pivot"] == [bool(v) for v in piv[i]]
    if hard and bin(mask).count("1") > 1:
        assert clamps > 0


@pytest.mark.parametrize("n", [64, 128, 256])
def test_transforms_match(n):
    rng = np.random.default_rng(n + 7)
    xr = rng.integers(-(1 << 17), 1 << 17, (3, n))
    xi = rng.integers(-(1 << 17), 1 << 17, (3, n))
    fr, fi = V.dft(xr, xi)
    br, bi = V.idft(xr, xi)
    for row in range(3):
        x = [(int(a), int(b)) for a, b in zip(xr[row], xi[row])]
        assert A.dft_fixed(x, n) == [(int(a), int(b)) for a, b in zip(fr[row], fi[row])]
        assert A.idft_fixed(x, n) == [(int(a), int(b)) for a, b in zip(br[row], bi[row])]


@pytest.mark.parametrize("mod", range(4))
@pytest.mark.parametrize("ncode", range(3))
def test_demap_matches(mod, ncode):
    rng = np.random.default_rng(10 * mod + ncode)
    num = 300
    y_re = rng.integers(-40000, 40000, num)
    y_im = rng.integers(-40000, 40000, num)
    sb_re = rng.integers(-20000, 20000, num)
    sb_im = rng.integers(-20000, 20000, num)
    for gm, rho in ((131000, 0), (90000, 30000), (128, 64881), (120000, 60000)):
        ig = A.ig_from_gamma(gm, ncode)
        b = A.b_from(gm, rho, mod)
        for pass1 in (True, False):
            got = V.demap(y_re, y_im, sb_re, sb_im, ig, b, mod, ncode, pass1)
            for i in range(num):
                y = (int(y_re[i]), int(y_im[i]))
                sb = (int(sb_re[i]), int(sb_im[i]))
                ref = A.demap_sample(y, sb, ig, b, mod, ncode, pass1)
                assert ref["llr"] == [int(v) for v in got["llr"][i]]
                assert ref["sat"] == int(got["sat"][i])
                assert ref["sbar"] == (int(got["sbar_re"][i]), int(got["sbar_im"][i]))
                assert ref["dft_in"] == (int(got["dft_re"][i]), int(got["dft_im"][i]))
                assert ref["rho_term"] == int(got["rho_term"][i])
                assert ref["xt"] == (int(got["xt_re"][i]), int(got["xt_im"][i]))


def test_demap_extreme_b():
    y = np.array([100, -100, 30000], dtype=np.int64)
    for b in ((65536, -128), (131071, -3), (70000, -60)):
        for mod in range(4):
            got = V.demap(y, y, y, y, (65536, -16), b, mod, 0, False)
            for i in range(3):
                ref = A.demap_sample((int(y[i]), int(y[i])), (int(y[i]), int(y[i])), (65536, -16), b, mod, 0, False)
                assert ref["llr"] == [int(v) for v in got["llr"][i]]
