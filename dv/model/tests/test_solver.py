"""Checks of the subcarrier solver against scipy.linalg."""

import numpy as np
import pytest
import scipy.linalg

from bzmodel import arith as A


def random_subcarrier(rng, mask=0xFF, spread_db=0.0, level=300.0, noise_var=400, xb_amp=0.0):
    gains = 10 ** (-np.linspace(0, spread_db, 8) / 20)
    h = (rng.normal(size=(64, 8)) + 1j * rng.normal(size=(64, 8))) * level / np.sqrt(2) * gains
    hq = np.clip(np.round(h.real), -2048, 2047) + 1j * np.clip(np.round(h.imag), -2048, 2047)
    x = (rng.choice([-1, 1], 8) + 1j * rng.choice([-1, 1], 8)) / np.sqrt(2)
    y = hq @ x + rng.normal(size=64) * 20 + 1j * rng.normal(size=64) * 20
    yq = np.round(y.real) + 1j * np.round(y.imag)
    hl = [[(int(hq[a, u].real), int(hq[a, u].imag)) for u in range(8)] for a in range(64)]
    yl = [(int(yq[a].real), int(yq[a].imag)) for a in range(64)]
    _, _, gd, go, zm, s = A.gram_and_mf(hl, yl, mask)
    xb = [(int(a), int(b)) for a, b in rng.integers(-int(xb_amp), int(xb_amp) + 1, (8, 2))]
    lu = [noise_var] * 8
    return gd, go, s, zm, xb, lu


def float_system(gd, go, s, zm, xb, lu, mask, pass1):
    act = [(mask >> u) & 1 for u in range(8)]
    g = np.zeros((8, 8), complex)
    for u in range(8):
        g[u, u] = gd[u] if act[u] else 0
    for o, (u, v) in enumerate(A.OFF_PAIRS):
        if act[u] and act[v]:
            g[u, v] = go[o][0] + 1j * go[o][1]
            g[v, u] = np.conj(g[u, v])
    lm = np.array([A.usat(A.rnd(v, s + 2), 17) for v in lu], float)
    amat = g + np.diag(lm)
    for u in range(8):
        if not act[u]:
            amat[u, :] = 0
            amat[:, u] = 0
            amat[u, u] = A.INACTIVE_DIAG
    z = np.array([complex(*zm[u]) if act[u] else 0 for u in range(8)]) * 2 ** A.Z_OFFSET
    xbf = np.array([complex(*v) for v in xb]) / 2 ** 14
    r = z if pass1 else z - g @ xbf
    return amat, r, lm


@pytest.mark.parametrize("seed", range(12))
@pytest.mark.parametrize("pass1", [True, False])
def test_solver_against_scipy(seed, pass1):
    rng = np.random.default_rng(seed)
    mask = 0xFF if seed % 3 else int(rng.integers(1, 256))
    gd, go, s, zm, xb, lu = random_subcarrier(rng, mask, spread_db=seed, xb_amp=0 if pass1 else 16000)
    out = A.solve_subcarrier(gd, go, s, zm, xb, lu, mask, False, pass1)
    amat, r, lm = float_system(gd, go, s, zm, xb, lu, mask, pass1)
    e_ref = scipy.linalg.solve(amat, r, assume_a="her") * 2 ** 14
    e_got = np.array([complex(*v) for v in out["e"]])
    scale = max(1.0, np.max(np.abs(e_ref)))
    assert np.max(np.abs(e_got - e_ref)) < 4 + 2e-3 * scale
    ainv = scipy.linalg.inv(amat)
    for u in range(8):
        if (mask >> u) & 1:
            t_ref = lm[u] * ainv[u, u].real * 2 ** 17
            assert abs(out["t"][u] - t_ref) < 16 + 2e-3 * t_ref
        else:
            assert out["t"][u] == 0 and out["e"][u] == (0, 0)
    assert not any(out["pivot"])


@pytest.mark.parametrize("seed", range(16))
def test_equilibrated_solver_against_scipy(seed):
    # a weak user's correction is es * 2^q, so its error grows with 2^q
    rng = np.random.default_rng(300 + seed)
    mask = 0xFF if seed % 3 else int(rng.integers(1, 256))
    pass1 = seed % 2 == 0
    gd, go, s, zm, xb, lu = random_subcarrier(rng, mask, spread_db=20.0 + 1.5 * seed, level=1000.0,
                                              noise_var=int(rng.integers(1, 2000)), xb_amp=0 if pass1 else 16000)
    out = A.solve_subcarrier(gd, go, s, zm, xb, lu, mask, False, pass1, detail=True)
    amat, r, lm = float_system(gd, go, s, zm, xb, lu, mask, pass1)
    q = np.array(out["q"])
    top = int(np.argmax(np.diag(amat).real))
    assert q[top] == 0 and np.all(q <= A.Q_MAX)
    if mask == 0xFF:
        assert q[7] > 0
    for u in range(8):
        assert out["a"][u][u][0] == int(amat[u, u].real) << (2 * q[u])
        assert out["a"][u][u][0] < 1 << 17
    e_ref = scipy.linalg.solve(amat, r, assume_a="her") * 2 ** 14
    e_got = np.array([complex(*v) for v in out["e"]])
    scale = max(1.0, np.max(np.abs(e_ref)))
    assert np.all(np.abs(e_got - e_ref) < (4 + 2e-3 * scale) * 2.0 ** q)
    ainv = scipy.linalg.inv(amat)
    for u in range(8):
        if (mask >> u) & 1:
            t_ref = lm[u] * ainv[u, u].real * 2 ** 17
            assert abs(out["t"][u] - t_ref) < 16 + 2e-3 * t_ref
    assert not any(out["pivot"])


def test_block_exponent_and_z_scaling():
    assert A.block_exponent([(1 << 16) - 1] + [0] * 7, 0xFF) == 0
    assert A.block_exponent([1 << 16] + [0] * 7, 0xFF) == 1
    assert A.block_exponent([1 << 40] + [0] * 7, 0xFF) == 15
    # inactive users never set the exponent
    assert A.block_exponent([100, 1 << 30] + [0] * 6, 0x01) == 0
    rng = np.random.default_rng(9)
    for level in (30.0, 300.0, 3000.0):
        h = np.clip(np.round(rng.normal(size=(64, 8, 2)) * level), -2048, 2047).astype(int)
        y = np.clip(np.round(rng.normal(size=(64, 2)) * level * 4), -32768, 32767).astype(int)
        hl = [[(int(h[a, u, 0]), int(h[a, u, 1])) for u in range(8)] for a in range(64)]
        yl = [(int(y[a, 0]), int(y[a, 1])) for a in range(64)]
        g, z, gd, go, zm, s = A.gram_and_mf(hl, yl, 0xFF)
        assert s <= 14
        if s > 0:
            assert 1 << 15 <= max(gd) < 1 << 16
        assert zm == [A.csat(A.crnd(v, s + 1), 18) for v in z]


@pytest.mark.parametrize("seed", range(40))
def test_ldl_error_bound(seed):
    rng = np.random.default_rng(1000 + seed)
    mask = int(rng.integers(1, 256)) if seed % 2 else 0xFF
    noise_var = int(rng.integers(1, 65536))
    gd, go, s, zm, xb, lu = random_subcarrier(rng, mask, spread_db=float(seed % 25), noise_var=noise_var)
    out = A.solve_subcarrier(gd, go, s, zm, xb, lu, mask, False, True, detail=True)
    if any(out["pivot"]):
        return
    lmat = np.eye(8, dtype=complex)
    for i in range(8):
        for k in range(i):
            lmat[i, k] = complex(*out["l"][i][k]) / 4096
    dmat = np.diag(np.array(out["d"], float))
    amat = np.array([[complex(*out["a"][i][j]) for j in range(8)] for i in range(8)])
    err = np.abs(lmat @ dmat @ lmat.conj().T - amat)
    for i in range(8):
        for j in range(8):
            bound = 2.0 ** -9 * max(amat[i, i].real, amat[j, j].real) + 4
            assert err[i, j] <= bound, (i, j, err[i, j], bound)


def test_pass1_ignores_feedback():
    rng = np.random.default_rng(7)
    gd, go, s, zm, xb, lu = random_subcarrier(rng, xb_amp=20000)
    a = A.solve_subcarrier(gd, go, s, zm, xb, lu, 0xFF, False, True)
    b = A.solve_subcarrier(gd, go, s, zm, [(0, 0)] * 8, lu, 0xFF, False, True)
    assert a == b


def test_erased_block_gives_zero():
    rng = np.random.default_rng(8)
    gd, go, s, zm, xb, lu = random_subcarrier(rng)
    out = A.solve_subcarrier(gd, go, s, zm, xb, lu, 0xFF, True, True)
    assert out["e"] == [(0, 0)] * 8 and out["t"] == [0] * 8 and not any(out["pivot"])


def test_pivot_clamp_on_singular_matrix():
    # two users with one channel make G rank deficient at a tiny loading
    gd = [100000] * 8
    go = [(100000, 0) if (u, v) == (0, 1) else (0, 0) for (u, v) in A.OFF_PAIRS]
    out = A.solve_subcarrier(gd, go, 0, [(0, 0)] * 8, [(0, 0)] * 8, [1] * 8, 0xFF, False, True, detail=True)
    assert out["pivot"][1] and not out["pivot"][0]
    assert out["d"][1] == out["floor"] == 100000 >> 10
    masked = A.solve_subcarrier(gd, go, 0, [(0, 0)] * 8, [(0, 0)] * 8, [1] * 8, 0xFD, False, True)
    assert not any(masked["pivot"])


def test_shift_range_of_pivot_reciprocal():
    shifts = set()
    for d in list(range(1, 4096)) + list(range(4096, 1 << 17, 97)) + [(1 << 17) - 1]:
        _, ye = A.recip(A.norm(d, 0))
        shifts.add(-ye - 12)
    # 5 occurs only for d = 1, which the floor allows when Amax < 2048
    assert min(shifts) == 5 and max(shifts) == 22
