"""Zadoff-Chu recurrence and table against the closed form."""

import math

import numpy as np
import pytest

from cemodel import channel as C
from cemodel import fmt as F


@pytest.mark.parametrize("n", [64, 128, 256])
@pytest.mark.parametrize("q", [1, 3, 25, 127])
def test_phase_recurrence(n, q):
    k = np.arange(n)
    assert np.array_equal(F.zc_phase(q, n), (q * k * k) % (2 * n))


@pytest.mark.parametrize("n", [64, 128, 256])
def test_largest_root(n):
    q = 2 * n - 1
    k = np.arange(n, dtype=object)
    assert F.zc_phase(q, n).tolist() == [int(v) for v in (q * k * k) % (2 * n)]


@pytest.mark.parametrize("n,q", [(64, 1), (64, 127), (128, 5), (128, 255), (256, 511), (256, 77)])
def test_table_matches_closed_form(n, q):
    c, s = F.zc_conj(q, n)
    table = (c + 1j * s) / 65536.0
    exact = np.conj(np.exp(-1j * math.pi * q * np.arange(n) ** 2 / n))
    assert np.abs(table - exact).max() < 1.1 / 65536
    assert np.allclose(exact, np.conj(C.zc_sequence(q, n)))


def test_table_words():
    # round half up in double precision, Q1.16 in 18 bits
    assert F.ZC_COS[0] == 65536 and F.ZC_SIN[0] == 0
    assert F.ZC_COS[128] == 0 and F.ZC_SIN[128] == 65536
    assert F.ZC_COS[256] == -65536 and F.ZC_SIN[384] == -65536
    assert F.ZC_COS[64] == 46341 and F.ZC_SIN[64] == 46341
    assert max(abs(F.ZC_COS).max(), abs(F.ZC_SIN).max()) < 1 << 17
    for i in range(512):
        assert F.ZC_COS[i] == math.floor(math.cos(2 * math.pi * i / 512) * 65536 + 0.5)


@pytest.mark.parametrize("n", [64, 128, 256])
def test_rom_index(n):
    p = F.zc_phase(3, n)
    assert np.array_equal(F.zc_rom_index(3, n), (p * (256 // n)) % 512)


def test_sequence_is_cazac():
    # unit modulus and an ideal periodic autocorrelation for an odd root
    for n, q in ((64, 1), (128, 5), (256, 3)):
        x = C.zc_sequence(q, n)
        corr = np.fft.ifft(np.abs(np.fft.fft(x)) ** 2)
        assert np.allclose(np.abs(x), 1.0)
        assert abs(corr[0]) == pytest.approx(n, rel=1e-9)
        assert np.abs(corr[1:]).max() < 1e-6 * n
