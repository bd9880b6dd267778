"""22-bit transforms against numpy.fft and the detector's scalar path."""

import numpy as np
import pytest

from cemodel import xf

LIMIT = 1 << 21


def _random(rng, n, amp, rows=None):
    shape = (n,) if rows is None else (rows, n)
    return rng.integers(-amp, amp + 1, shape), rng.integers(-amp, amp + 1, shape)


@pytest.mark.parametrize("n", [64, 128, 256])
def test_forward_matches_numpy(n):
    rng = np.random.default_rng(n)
    re, im = _random(rng, n, 60000)
    got = np.array(xf.forward_dft(list(zip(re, im)), n))
    ref = np.fft.fft(re + 1j * im) * xf.dft_gain(n)
    err = np.abs(got[:, 0] + 1j * got[:, 1] - ref)
    # rounding of about log4 N stages, each well under 2 LSB
    assert err.max() < 8.0
    assert np.abs(ref).max() > 1000.0


@pytest.mark.parametrize("n", [64, 128, 256])
def test_inverse_matches_numpy(n):
    rng = np.random.default_rng(n + 1)
    re, im = _random(rng, n, 60000)
    got = np.array(xf.inverse_dft(list(zip(re, im)), n))
    ref = np.fft.ifft(re + 1j * im) * n * xf.idft_gain(n)
    err = np.abs(got[:, 0] + 1j * got[:, 1] - ref)
    assert err.max() < 8.0


@pytest.mark.parametrize("n", [64, 128, 256])
def test_arrays_match_lists(n):
    rng = np.random.default_rng(n + 2)
    re, im = _random(rng, n, LIMIT - 1, rows=3)
    fr, fi = xf.forward_dft_array(re, im)
    br, bi = xf.inverse_dft_array(re, im)
    for row in range(3):
        x = list(zip(re[row], im[row]))
        assert xf.forward_dft(x, n) == list(zip(fr[row].tolist(), fi[row].tolist()))
        assert xf.inverse_dft(x, n) == list(zip(br[row].tolist(), bi[row].tolist()))


@pytest.mark.parametrize("code", [0, 1, 2])
def test_code_and_size_agree(code):
    n = xf.size_of(code)
    rng = np.random.default_rng(code)
    x = list(zip(*_random(rng, n, 5000)))
    assert xf.forward_dft(x, code) == xf.forward_dft(x, n)
    assert xf.inverse_dft(x, code) == xf.inverse_dft(x, n)


@pytest.mark.parametrize("n", [64, 128, 256])
def test_lane_order(n):
    rng = np.random.default_rng(n + 3)
    x = list(zip(*_random(rng, n, 30000)))
    lane = xf.dft_lane(x, n)
    natural = xf.forward_dft(x, n)
    perm = xf.bitrev_order(n)
    assert all(lane[j] == natural[perm[j]] for j in range(n))
    taps = xf.idft_lane([x[p] for p in perm], n)
    assert taps == xf.inverse_dft(x, n)


@pytest.mark.parametrize("n", [64, 128, 256])
def test_round_trip(n):
    # the pair's scale factors multiply to 1/N, which undoes the sum of N terms
    rng = np.random.default_rng(n + 4)
    re, im = _random(rng, n, 200000)
    fr, fi = xf.forward_dft_array(re, im)
    br, bi = xf.inverse_dft_array(fr, fi)
    # about one LSB of rounding per stage of either transform
    bound = 2 * xf.log_size(n)
    assert np.abs(br - re).max() <= bound
    assert np.abs(bi - im).max() <= bound


def test_wide_samples_do_not_wrap():
    # a full-scale impulse needs the 22-bit range in the first stages
    for n in (64, 128, 256):
        x = [(LIMIT - 1, -LIMIT)] + [(0, 0)] * (n - 1)
        out = xf.forward_dft(x, n)
        g = xf.dft_gain(n)
        assert all(abs(re - (LIMIT - 1) * g) <= 2 and abs(im + LIMIT * g) <= 2 for re, im in out)


@pytest.mark.parametrize("n", [64, 128, 256])
def test_saturates_at_22_bits(n):
    # a constant at full scale puts the whole energy in one bin
    x = [(LIMIT - 1, 0)] * n
    out = xf.forward_dft(x, n)
    assert out[0][0] == min(LIMIT - 1, round((LIMIT - 1) * n * xf.dft_gain(n)))
    assert max(abs(v) for pair in out for v in pair) < LIMIT
