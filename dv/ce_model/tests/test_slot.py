"""Slot arithmetic: orthogonality of the pilots, noise estimate, threshold and formats."""

import numpy as np
import pytest

from bzmodel import arith as A
from cemodel import channel as C
from cemodel import fmt as F
from cemodel import slot as S
from cemodel import xf

CODE = {64: 0, 128: 1, 256: 2}
OFF = -300.0


def run(desc, data):
    return S.estimate(desc, data.ya_re, data.ya_im, data.yb_re, data.yb_im)


def tap_energy(out, desc):
    """Kept-tap energy per antenna-averaged frame window, [2 frames, 4 windows]."""
    quarter = desc.n // 4
    power = out["power"].sum(axis=0)
    energy = np.zeros((2, 4))
    for c in range(2):
        for w in range(4):
            energy[c, w] = power[c, w * quarter:w * quarter + desc.taps].sum()
    return energy


@pytest.mark.parametrize("n", [64, 128, 256])
@pytest.mark.parametrize("user", [0, 3, 4, 6])
def test_each_user_lands_in_its_window(n, user):
    desc = F.Desc(ncode=CODE[n], q=5, taps=n // 8, m=2)
    gains = [OFF] * 8
    gains[user] = 0.0
    data = C.Slot(np.random.default_rng(user), desc, user_db=gains, paths=4, noise=False)
    energy = tap_energy(run(desc, data), desc)
    frame, window = user // 4, user % 4
    total = energy.sum()
    assert energy[frame, window] > 0.999 * total
    assert total > 0


@pytest.mark.parametrize("n", [64, 128, 256])
def test_kept_taps_match_the_channel(n):
    # unitary IDFT at 64 and 256, 2^-4 at 128, taps in Q16.2
    desc = F.Desc(ncode=CODE[n], q=3, taps=n // 8 + 1, m=2)
    data = C.Slot(np.random.default_rng(n), desc, paths=5, noise=False)
    out = run(desc, data)
    gain = np.sqrt(n) / (np.sqrt(2) if n == 128 else 1.0)
    for u in range(8):
        re, im = S.taps_of_user(out, desc, u)
        got = (re + 1j * im) / 4.0
        want = data.taps[:, :, u].T * gain
        assert np.abs(got - want).max() < 2.0 + 1e-3 * np.abs(want).max()


@pytest.mark.parametrize("n,m", [(64, 2), (64, 3), (128, 0), (128, 4), (256, 5)])
def test_noise_estimate_of_noise_only_slot(n, m):
    desc = F.Desc(ncode=CODE[n], q=1, taps=4, m=m)
    rng = np.random.default_rng(10 * n + m)
    data = C.Slot(rng, desc, level=0.0, sigma2=900.0)
    out = run(desc, data)
    taps = 64 * 8 * (1 << m)
    # the mean of `taps` exponential powers, within four standard deviations
    tolerance = 4.0 / np.sqrt(taps) + 0.01
    assert out["noise_var"] / 4.0 == pytest.approx(data.sigma2, rel=tolerance)


def test_noise_var_clamps():
    desc = F.Desc(ncode=0, q=1, taps=4, m=2)
    silent = C.Slot(np.random.default_rng(1), desc, level=0.0, noise=False)
    assert run(desc, silent)["noise_var"] == 1
    assert S.noise_var_of(1 << 40, desc) == F.NV_MAX


def test_noise_var_rounding():
    # rnd(Sn, 10 + m - h)
    for n, half in ((64, 0), (128, 1), (256, 0)):
        desc = F.Desc(ncode=CODE[n], q=1, taps=1, m=3)
        shift = 13 - half
        assert S.noise_var_of(5 << shift, desc) == 5
        assert S.noise_var_of((5 << shift) + (1 << (shift - 1)), desc) == 6
        assert S.noise_var_of((5 << shift) + (1 << (shift - 1)) - 1, desc) == 5


def test_level():
    desc = F.Desc(ncode=0, q=1, taps=4, m=2, t=0x18)
    assert S.level_of(1 << 20, desc) == (0x18 << 20) >> 15
    assert S.level_of(12345, F.Desc(ncode=0, q=1, taps=4, m=2, t=0)) == 0


def test_threshold_zeroes_weak_taps_only():
    desc0 = F.Desc(ncode=0, q=1, taps=12, m=2, t=0)
    desc1 = F.Desc(ncode=0, q=1, taps=12, m=2, t=255)
    data = C.Slot(np.random.default_rng(3), desc0, snr_db=10.0, paths=2, max_delay=3)
    off = run(desc0, data)
    on = run(desc1, data)
    assert not off["zeroed"].any()
    assert on["zeroed"].any()
    power = on["power"]
    for u in range(8):
        first = (u % 4) * 16
        p = power[:, u // 4, first:first + 12]
        assert np.array_equal(on["zeroed"][:, u], p < on["level"])
    assert on["level"] > 0 and on["noise_sum"] == off["noise_sum"]

    # the estimate is the DFT of the surviving taps
    antenna, user = 17, 2
    re, im = S.taps_of_user(on, desc1, user)
    keep = ~on["zeroed"][antenna, user]
    x = [(int(r) * 8, int(i) * 8) if k else (0, 0) for r, i, k in zip(re[antenna], im[antenna], keep)]
    f = xf.forward_dft(x + [(0, 0)] * (64 - 12), 64)
    want = [(int(A.sat(A.rnd(a, 5), 12)), int(A.sat(A.rnd(b, 5), 12))) for a, b in f]
    got = list(zip(on["h_re"][antenna, user].tolist(), on["h_im"][antenna, user].tolist()))
    assert got == want and not keep.all()


def test_masked_users_give_zero_and_count_nothing():
    desc = F.Desc(ncode=0, q=1, taps=6, m=2, mask=0x21)
    data = C.Slot(np.random.default_rng(4), desc, level=3000.0, snr_db=40.0)
    out = run(desc, data)
    for u in range(8):
        active = (0x21 >> u) & 1
        assert np.any(out["h_re"][:, u]) == bool(active)
        if not active:
            assert out["sat"][u] == 0 and not np.any(out["h_im"][:, u])
    assert out["sat"][0] > 0


def _scalar_antenna(desc, ya, yb, antenna, user):
    """One antenna and user through the arithmetic, written on Python ints."""
    n = desc.n
    nlog = n.bit_length() - 1
    c, s = F.zc_conj(desc.q, n)
    frame = []
    for k in range(n):
        cs = (int(c[k]), int(s[k]))
        prod = []
        for y in (ya, yb):
            yr, yi = int(y[0][antenna, k]), int(y[1][antenna, k])
            prod.append(A.csat(A.crnd((yr * cs[0] - yi * cs[1], yr * cs[1] + yi * cs[0]), 15), 18))
        pair = A.cadd(prod[0], prod[1]) if user < 4 else A.csub(prod[0], prod[1])
        frame.append((pair[0] * 8, pair[1] * 8))
    taps = A.idft_fixed([frame[A.bitrev(i, nlog)] for i in range(n)], n, width=22)
    first = (user % 4) * (n // 4)
    kept = [A.csat(A.crnd(taps[first + o], 3), 19) for o in range(desc.taps)]
    x = [(v[0] * 8, v[1] * 8) for v in kept] + [(0, 0)] * (n - desc.taps)
    out = A.dft_fixed(x, n, width=22)
    h = [None] * n
    for j in range(n):
        h[A.bitrev(j, nlog)] = A.csat(A.crnd(out[j], 5), 12)
    return h


@pytest.mark.parametrize("n", [64, 128])
def test_vector_path_matches_scalar_path(n):
    desc = F.Desc(ncode=CODE[n], q=9, taps=n // 8, m=2, t=0)
    data = C.Slot(np.random.default_rng(n + 7), desc, snr_db=20.0)
    out = run(desc, data)
    ya, yb = (data.ya_re, data.ya_im), (data.yb_re, data.yb_im)
    for antenna, user in ((0, 0), (13, 5), (63, 7)):
        h = _scalar_antenna(desc, ya, yb, antenna, user)
        got = list(zip(out["h_re"][antenna, user].tolist(), out["h_im"][antenna, user].tolist()))
        assert got == h


def test_beat_packing_round_trip():
    rng = np.random.default_rng(8)
    y_re = rng.integers(-32768, 32768, (64, 64))
    y_im = rng.integers(-32768, 32768, (64, 64))
    words = F.pilot_beats(y_re, y_im)
    assert len(words) == 512
    # beat 8k + g, lane a = antenna 8g + a, I low half
    k, g, a = 5, 3, 6
    lane = (words[8 * k + g] >> (32 * a)) & 0xFFFFFFFF
    assert lane & 0xFFFF == y_re[8 * g + a, k] & 0xFFFF
    assert lane >> 16 == y_im[8 * g + a, k] & 0xFFFF
    back = F.pilot_block(words, 64)
    assert np.array_equal(back[0], y_re) and np.array_equal(back[1], y_im)


def test_channel_beat_layout():
    rng = np.random.default_rng(9)
    h_re = rng.integers(-2048, 2048, (64, 8, 64))
    h_im = rng.integers(-2048, 2048, (64, 8, 64))
    words = F.channel_beats(h_re, h_im)
    k, g, u, a = 7, 2, 5, 1
    lane = (words[64 * k + 8 * g + u] >> (32 * a)) & 0xFFFFFFFF
    assert lane & 0xFFF == h_re[8 * g + a, u, k] & 0xFFF
    assert (lane >> 16) & 0xFFF == h_im[8 * g + a, u, k] & 0xFFF
    assert lane & 0xF000F000 == 0


def test_worked_examples_of_the_specification():
    desc = F.Desc(ncode=0, q=3, taps=9, m=2, t=0x20)
    i = F.zc_rom_index(3, 64)[5]
    assert i == 300 and (F.ZC_COS[i], F.ZC_SIN[i]) == (-56212, -33692)
    total = 2048 * 1280
    assert S.noise_var_of(total, desc) == 640
    assert S.level_of(total, desc) == 2560
    window, offset, kept, noise = S.window_masks(desc)
    assert list(np.flatnonzero(kept & (window == 1))) == list(range(16, 25))
    assert list(np.flatnonzero(noise & (window == 1))) == list(range(25, 29))
