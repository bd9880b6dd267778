"""The double-precision twin against scipy's own check and against the bit-exact model."""

import numpy as np
import scipy.linalg

from pcmodel import arith as A
from pcmodel import channel as CH
from pcmodel import fmt as F
from pcmodel import twin as T


def slot_pair(seed, n=64, mask=0xFF, **kw):
    rng = np.random.default_rng(seed)
    ch = CH.Channel(rng, n, **kw)
    limits = CH.limits_for(rng)
    alpha = CH.alpha_for(20.0)
    desc = F.Desc(ncode=F.SIZES.index(n), blocks=1, mask=mask, alpha=alpha)
    return ch, A.Slot(desc, ch.h_re, ch.h_im, limits), T.prepare(ch.h, mask, alpha, limits), limits


def test_twin_inverse_is_an_inverse():
    ch, slot, twin, limits = slot_pair(1, spread_db=20.0)
    assert twin["inverse_check"] < 1e-9
    h = np.transpose(ch.h, (2, 0, 1))
    for k in range(0, 64, 9):
        hc = np.conj(h[k])
        c = hc.conj().T @ hc + CH.alpha_for(20.0) / 4.0 * np.eye(8)
        assert np.allclose(c @ twin["a"][k], np.eye(8), atol=1e-9)
        assert np.allclose(twin["a"][k], scipy.linalg.inv(c))


def test_twin_power_meets_the_limits():
    ch, slot, twin, limits = slot_pair(2, n=128)
    power = twin["beta"] ** 2 * F.S_REF * twin["p"]
    lim = np.asarray(limits) * float(F.LIMIT_UNIT)
    assert np.all(power <= lim * (1 + 1e-12))
    assert np.isclose(power[twin["c"]], lim[twin["c"]])


def test_model_against_twin():
    for seed, kw in ((3, {}), (4, dict(spread_db=20.0)), (5, dict(mask=0x7F, user_db=[0, 0, 0, 0, -20, -20, -20, 0]))):
        ch, slot, twin, limits = slot_pair(seed, **kw)
        assert slot.beta["c"] == twin["c"]
        beta = A.beta_value(slot.bm, slot.be)
        assert twin["beta"] * (1 - 2e-3) < beta <= twin["beta"] * (1 + 1e-3)
        assert np.allclose(slot.p_float(), twin["p"], rtol=3e-3)
        rng = np.random.default_rng(seed)
        s_re, s_im = CH.qam(rng, (64, F.NUSR))
        x_re, x_im, saturated = slot.block(s_re, s_im)
        xt = T.precode(twin, s_re + 1j * s_im, slot.desc.mask)
        err = np.abs(x_re + 1j * x_im - xt)
        assert saturated == 0
        assert np.sqrt(np.mean(err ** 2)) < 1e-2 * np.sqrt(np.mean(np.abs(xt) ** 2))


def test_masked_user_adds_no_power():
    ch, slot, twin, limits = slot_pair(6, mask=0x7F)
    h_re = ch.h_re.copy()
    h_re[:, 7, :] = 0
    other = A.Slot(slot.desc, h_re, ch.h_im * np.array([1] * 7 + [0])[None, :, None], limits)
    assert other.acc == slot.acc and (other.bm, other.be) == (slot.bm, slot.be)
