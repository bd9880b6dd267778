"""Data generation: symbol energy, Gray map, noise register and delays."""

import numpy as np
import pytest

from bzmodel import arith as A
from bzmodel import channel as C


@pytest.mark.parametrize("mod", range(4))
def test_gray_map_and_energy(mod):
    mb = mod + 1
    bits = np.array([[(i >> (mb - 1 - k)) & 1 for k in range(mb)] for i in range(1 << mb)])
    levels = C.gray_levels(bits, mb)
    assert sorted(levels.tolist()) == list(range(-(1 << mb) + 1, 1 << mb, 2))
    order = np.argsort(levels)
    for a, b in zip(order[:-1], order[1:]):
        assert np.sum(bits[a] != bits[b]) == 1
    assert levels[0] > 0  # all-zero bits give a positive level, so a positive LLR favours 0
    sym, _ = C.qam_symbols(np.random.default_rng(mod), mod, 200000)
    assert abs(np.mean(np.abs(sym) ** 2) - 1.0) < 0.02
    # the hard decision of the demapper inverts the map
    for word in bits:
        llr = [1 if b == 0 else -1 for b in word]
        assert A._hard(llr, mb) == C.gray_levels(word[None], mb)[0]


def test_noise_register_and_level():
    rng = np.random.default_rng(1)
    slot = C.Slot(rng, 64, 0xFF, [0] * 8, 4, snr_db=10.0, spread_db=0.0)
    assert slot.noise_var == int(np.round(4 * slot.sigma2))
    noise = []
    for blk in slot.blocks:
        xf = np.fft.fft(blk["x"], axis=1) / 8.0
        y = blk["y_re"] + 1j * blk["y_im"]
        noise.append(y - np.einsum("kau,uk->ka", slot.h_true, xf))
    assert abs(np.var(np.concatenate(noise)) / slot.sigma2 - 1.0) < 0.1
    power = np.mean(np.abs(slot.h_true[:, :, 0]) ** 2)
    assert abs(10 * np.log10(power / slot.sigma2) - 10.0) < 1.0
    assert np.max(np.abs(slot.h_re)) <= C.H_LIMIT + 1


def test_multipath_within_prefix():
    rng = np.random.default_rng(2)
    resp = C.multipath(rng, 256, 32, 4, (64, 8))
    taps = np.fft.ifft(resp, axis=0)
    energy = np.sum(np.abs(taps) ** 2, axis=(1, 2))
    assert np.sum(energy[32:]) < 1e-20 * np.sum(energy)
    assert np.count_nonzero(energy > 1e-12 * energy.max()) == 4
