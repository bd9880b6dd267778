"""The bit-exact model against the double-precision twin and the true channel."""

import numpy as np
import pytest

from cemodel import channel as C
from cemodel import fmt as F
from cemodel import slot as S
from cemodel import twin as T

CODE = {64: 0, 128: 1, 256: 2}


def both(desc, data):
    out = S.estimate(desc, data.ya_re, data.ya_im, data.yb_re, data.yb_im)
    twin = T.estimate(desc, data.ya_re + 1j * data.ya_im, data.yb_re + 1j * data.yb_im)
    return out["h_re"] + 1j * out["h_im"], twin, out


@pytest.mark.parametrize("n,taps,m", [(64, 8, 2), (64, 12, 2), (128, 16, 3), (128, 24, 3), (256, 32, 5)])
def test_model_follows_twin_at_high_snr(n, taps, m):
    desc = F.Desc(ncode=CODE[n], q=7, taps=taps, m=m, t=0)
    data = C.Slot(np.random.default_rng(n + taps), desc, snr_db=40.0, spread_db=6.0, paths=4)
    h, twin, _ = both(desc, data)
    diff = np.abs(h - twin["h"])
    # the output rounding alone gives 1/6 LSB^2
    assert np.mean(diff ** 2) < 0.4
    assert diff.max() < 3.0


@pytest.mark.parametrize("n", [64, 128, 256])
def test_twin_error_is_the_kept_noise(n):
    # averaging A and B halves sigma^2, and L of the N taps carry it
    taps = n // 8
    desc = F.Desc(ncode=CODE[n], q=3, taps=taps, m=2)
    data = C.Slot(np.random.default_rng(n), desc, snr_db=15.0, paths=3)
    h, twin, _ = both(desc, data)
    want = data.sigma2 / 2 * taps / n
    assert np.mean(np.abs(twin["h"] - data.h_true) ** 2) == pytest.approx(want, rel=0.1)
    assert np.mean(np.abs(h - data.h_true) ** 2) == pytest.approx(want, rel=0.1)


def test_noise_estimates_agree():
    for n in (64, 128, 256):
        desc = F.Desc(ncode=CODE[n], q=1, taps=n // 16, m=3)
        data = C.Slot(np.random.default_rng(n + 1), desc, snr_db=10.0)
        _, twin, out = both(desc, data)
        assert out["noise_var"] / 4.0 == pytest.approx(twin["sigma2"], rel=0.01)


def test_threshold_agrees_with_twin():
    desc = F.Desc(ncode=0, q=1, taps=12, m=2, t=64)
    data = C.Slot(np.random.default_rng(5), desc, snr_db=30.0, paths=3, max_delay=8)
    h, twin, out = both(desc, data)
    zeroed_twin = np.zeros_like(out["zeroed"])
    for u in range(8):
        first = (u % 4) * 16
        seg = twin["taps"][:, u // 4, first:first + 12]
        zeroed_twin[:, u] = np.abs(seg) ** 2 < twin["level"]
    # only taps within a hair of the level may decide differently
    assert np.mean(out["zeroed"] != zeroed_twin) < 0.002
    assert np.mean(np.abs(h - twin["h"]) ** 2) < 1.0
