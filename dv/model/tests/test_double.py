"""The double-precision twin against scipy and against the bit-exact model."""

import numpy as np
import scipy.linalg

from bzmodel import channel as C
from bzmodel import double as D
from bzmodel import tlm


def test_twin_pass1_is_linear_mmse():
    rng = np.random.default_rng(21)
    slot = C.Slot(rng, 64, 0xFF, [1] * 8, 1, snr_db=5.0, spread_db=10.0)
    h = slot.h_re + 1j * slot.h_im
    y = (slot.blocks[0]["y_re"] + 1j * slot.blocks[0]["y_im"])[None]
    out = D.detect(h, y, slot.noise_var, [1] * 8, 0xFF, 1)
    e = np.zeros((64, 8), complex)
    for k in range(64):
        gram = h[k].conj().T @ h[k]
        e[k] = scipy.linalg.solve(gram + np.eye(8) * slot.noise_var / 4, h[k].conj().T @ y[0, k], assume_a="her")
    assert np.allclose(out["xt"][0][0] * out["gamma"][0][0][:, None], np.fft.ifft(e, axis=0).T * 8)


def test_model_tracks_twin():
    rng = np.random.default_rng(22)
    mods = [0, 1, 2, 3, 0, 1, 2, 3]
    slot = C.Slot(rng, 64, 0xFF, mods, 6, snr_db=10.0, spread_db=10.0)
    desc = tlm.Descriptor(0, 8, 3, 6, 0xFF, mods, slot.noise_var)
    ch = tlm.SlotChannel(desc, slot.h_re, slot.h_im)
    y_re = np.stack([b["y_re"] for b in slot.blocks])
    y_im = np.stack([b["y_im"] for b in slot.blocks])
    z_re, z_im = ch.zm(y_re, y_im)
    fix = tlm.detect(desc, ch.gram, z_re, z_im, keep_xt=True)
    dbl = D.detect(slot.h_re + 1j * slot.h_im, y_re + 1j * y_im, slot.noise_var, mods, 0xFF, 3)
    x = np.stack([b["x"] for b in slot.blocks])
    for p in range(3):
        mse_fix = np.mean(np.abs(fix["xt"][p] - x) ** 2, axis=(0, 2))
        mse_dbl = np.mean(np.abs(dbl["xt"][p] - x) ** 2, axis=(0, 2))
        assert np.all(np.abs(10 * np.log10(mse_fix / mse_dbl)) < 0.1)
