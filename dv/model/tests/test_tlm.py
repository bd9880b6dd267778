"""Whole-block model: the vectorized chain against the scalar reference path,
the pass-1 invariants and the framing rules of the interface specification."""

import os
import sys

import numpy as np
import pytest
import scipy.linalg

from bzmodel import arith as A
from bzmodel import channel as C
from bzmodel import tlm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import gen  # noqa: E402


def make_block(seed, n=64, mods=(0, 1, 2, 3, 0, 1, 2, 3), mask=0xFF, snr=6.0, nblk=1, passes=3, spread=8.0):
    rng = np.random.default_rng(seed)
    slot = C.Slot(rng, n, mask, mods, nblk, snr_db=snr, spread_db=spread)
    desc = tlm.Descriptor({64: 0, 128: 1, 256: 2}[n], n // 8, passes, nblk, mask, mods, slot.noise_var)
    ch = tlm.SlotChannel(desc, slot.h_re, slot.h_im)
    zs = [ch.zm(b["y_re"], b["y_im"]) for b in slot.blocks]
    return slot, desc, ch, zs


def reference_detect(desc, ch, z_re, z_im):
    """Every pass of one block on the scalar arith path."""
    n = desc.n
    nlog = desc.nlog
    gram = ch.gram
    act = desc.active()
    rho = [0] * 8
    sbar = [[(0, 0)] * n for _ in range(8)]
    xb = [[(0, 0)] * 8 for _ in range(n)]
    llr = [None] * 8
    for p in range(1, desc.passes + 1):
        pass1 = p == 1
        final = p == desc.passes
        lu = [A.loading(desc.noise_var, rho[u], pass1) for u in range(8)]
        e = [None] * n
        tsum = [0] * 8
        for k in range(n):
            out = A.solve_subcarrier(
                [int(v) for v in gram["gd"][k]],
                [(int(a), int(b)) for a, b in zip(gram["go_re"][k], gram["go_im"][k])],
                int(gram["s"][k]),
                [(int(a), int(b)) for a, b in zip(z_re[k], z_im[k])],
                xb[k], lu, desc.mask, False, pass1)
            e[k] = out["e"]
            tsum = [a + b for a, b in zip(tsum, out["t"])]
        new_rho = [0] * 8
        new_sbar = [[(0, 0)] * n for _ in range(8)]
        dft_in = [[(0, 0)] * n for _ in range(8)]
        for u in range(8):
            if not act[u]:
                continue
            gm = A.gamma_from_sum(tsum[u], nlog)
            ig = A.ig_from_gamma(gm, desc.ncode)
            b = A.b_from(gm, rho[u], desc.mods[u])
            y = A.idft_fixed([e[A.bitrev(p_, nlog)][u] for p_ in range(n)], n)
            racc = 0
            values = []
            for t in range(n):
                d = A.demap_sample(y[t], sbar[u][t], ig, b, desc.mods[u], desc.ncode, pass1)
                values.append(d["llr"])
                new_sbar[u][t] = d["sbar"]
                dft_in[u][t] = d["dft_in"]
                racc += d["rho_term"]
            if final:
                llr[u] = values
            else:
                new_rho[u] = A.rho_from_acc(racc, desc.mods[u], nlog)
        if not final:
            xb = [[(0, 0)] * 8 for _ in range(n)]
            for u in range(8):
                f = A.dft_fixed(dft_in[u], n)
                for p_ in range(n):
                    xb[A.bitrev(p_, nlog)][u] = f[p_]
            rho = new_rho
            sbar = new_sbar
    return llr, rho


@pytest.mark.parametrize("seed,n,passes", [(1, 64, 3), (2, 128, 2)])
def test_chain_matches_scalar_reference(seed, n, passes):
    slot, desc, ch, zs = make_block(seed, n=n, passes=passes)
    out = tlm.detect(desc, ch.gram, np.stack([zs[0][0]]), np.stack([zs[0][1]]))
    llr_ref, rho_ref = reference_detect(desc, ch, zs[0][0], zs[0][1])
    for u in range(8):
        assert out["llr"][0][u].tolist() == llr_ref[u]
    assert [int(v) for v in out["rho"][0]] == rho_ref


def test_pass1_equals_mmse():
    slot, desc, ch, zs = make_block(3, passes=1, snr=10.0)
    z_re, z_im = zs[0]
    gram = ch.gram
    lm_scale = 2.0 ** -(gram["s"].astype(float) + 2)
    out = tlm.detect(desc, gram, np.stack([z_re]), np.stack([z_im]))
    worst = 0.0
    for k in range(desc.n):
        gd = [int(v) for v in gram["gd"][k]]
        go = [(int(a), int(b)) for a, b in zip(gram["go_re"][k], gram["go_im"][k])]
        zm = [(int(a), int(b)) for a, b in zip(z_re[k], z_im[k])]
        lu = [desc.noise_var] * 8
        e = A.solve_subcarrier(gd, go, int(gram["s"][k]), zm, [(7, 7)] * 8, lu, 0xFF, False, True)["e"]
        g = np.diag(np.array(gd, float)).astype(complex)
        for o, (u, v) in enumerate(A.OFF_PAIRS):
            g[u, v] = complex(*go[o])
            g[v, u] = np.conj(g[u, v])
        amat = g + np.eye(8) * desc.noise_var * lm_scale[k]
        z = np.array([complex(*v) for v in zm]) * 2 ** A.Z_OFFSET
        ref = scipy.linalg.solve(amat, z, assume_a="her") * 2 ** 14
        got = np.array([complex(*v) for v in e])
        worst = max(worst, np.max(np.abs(got - ref)) / max(1.0, np.max(np.abs(ref))))
    assert worst < 5e-3
    # the pass-1 LLRs follow from exactly these corrections
    llr_ref, _ = reference_detect(desc, ch, z_re, z_im)
    assert all(out["llr"][0][u].tolist() == llr_ref[u] for u in range(8))


def test_pass1_ignores_stale_state():
    rng = np.random.default_rng(4)
    for _ in range(200):
        y = (int(rng.integers(-30000, 30000)), int(rng.integers(-30000, 30000)))
        sb = (int(rng.integers(-20000, 20000)), int(rng.integers(-20000, 20000)))
        mod = int(rng.integers(0, 4))
        ig, b = A.ig_from_gamma(120000, 0), A.b_from(120000, 0, mod)
        assert A.demap_sample(y, sb, ig, b, mod, 0, True) == A.demap_sample(y, (0, 0), ig, b, mod, 0, True)
    for rho in (0, 1000, 64881):
        assert A.loading(1234, rho, True) == 1234


def test_blocks_are_independent():
    slot, desc, ch, zs = make_block(5, nblk=3, passes=4, snr=12.0)
    z_re = np.stack([z[0] for z in zs])
    z_im = np.stack([z[1] for z in zs])
    both = tlm.detect(desc, ch.gram, z_re, z_im)
    for i in range(3):
        alone = tlm.detect(desc, ch.gram, z_re[i:i + 1], z_im[i:i + 1])
        for u in range(8):
            assert np.array_equal(both["llr"][i][u], alone["llr"][0][u])
        assert np.array_equal(both["gamma"][i], alone["gamma"][0])


@pytest.mark.parametrize("seed", range(4))
def test_rho_within_range(seed):
    slot, desc, ch, zs = make_block(10 + seed, snr=[-10.0, 0.0, 15.0, 30.0][seed], passes=4)
    out = tlm.detect(desc, ch.gram, np.stack([zs[0][0]]), np.stack([zs[0][1]]))
    for sc in out["scalars"]:
        assert np.all(sc["rho"] >= 0) and np.all(sc["rho"] <= A.RHO_MAX)
    for racc in (-(1 << 31), -1, 0, 1, 1 << 20, (1 << 31) - 1):
        for mod in range(4):
            for nlog in (6, 7, 8):
                assert 0 <= A.rho_from_acc(racc, mod, nlog) <= A.RHO_MAX


def test_llr_packing_order():
    llr = np.array([[1, -2], [3, -4], [5, 6], [7, -128]])
    words = tlm.llr_words(llr)
    assert len(words) == 1
    assert int(words[0]) == 0x80070605FC03FE01


def test_stream_codecs_roundtrip():
    rng = np.random.default_rng(6)
    h_re = rng.integers(-2048, 2048, (64, 64, 8))
    h_im = rng.integers(-2048, 2048, (64, 64, 8))
    junk = rng.integers(0, 1 << 32, (64 * 64, 8), dtype=np.uint64)
    lanes = tlm.encode_channel(h_re, h_im, junk)
    # beat order k, g, u and lane a holds antenna 8g + a
    assert lanes[(5 * 8 + 2) * 8 + 3, 4] & 0xFFF == h_re[5, 20, 3] & 0xFFF
    back = tlm.decode_channel(lanes, 64)
    assert np.array_equal(back[0], h_re) and np.array_equal(back[1], h_im)
    y_re = rng.integers(-32768, 32768, (64, 64))
    y_im = rng.integers(-32768, 32768, (64, 64))
    lanes = tlm.encode_antenna(y_re, y_im)
    assert lanes[7 * 8 + 1, 6] >> 16 == y_im[7, 14] & 0xFFFF
    back = tlm.decode_antenna(lanes, 64)
    assert np.array_equal(back[0], y_re) and np.array_equal(back[1], y_im)


# Framing rules, on small generated cases

BASE = {"n": 64, "cp": 8, "passes": 1, "blocks": 4, "mask": 3, "mod": 0, "snr_db": 0}


def run_case(slots, **faults):
    case = dict(seed=1, defaults=BASE, slots=slots)
    case.update(faults)
    _, _, _, _, _, res = gen.build(case)
    return [(b["tag"], b["blk"], int(b["erased"])) for b in res.blocks], res


def test_clean_stream():
    blocks, res = run_case([{}, {"blocks": 2}])
    assert blocks == [(0, 0, 0), (0, 1, 0), (0, 2, 0), (0, 3, 0), (1, 0, 0), (1, 1, 0)]
    assert res.counters["ERR_ANT"] == 0 and res.counters["SLOTS_DONE"] == 2
    assert len(res.llr) == 6 * 2 * 16
    assert len(res.status) == 6


def test_ant_lost_tlast_costs_two_blocks():
    blocks, res = run_case([{}], ant_faults=[{"slot": 0, "block": 1, "kind": "lost_tlast"}])
    assert blocks == [(0, 0, 0), (0, 1, 1), (0, 2, 1), (0, 3, 0)]
    assert res.counters["ERR_ANT"] == 2


def test_ant_early_and_extra():
    blocks, res = run_case([{}], ant_faults=[{"slot": 0, "block": 0, "kind": "early_tlast", "beats": 511},
                                             {"slot": 0, "block": 2, "kind": "extra", "beats": 1}])
    assert blocks == [(0, 0, 1), (0, 1, 0), (0, 2, 1), (0, 3, 0)]
    assert res.counters["ERR_ANT"] == 2


def test_ant_tags_ahead_and_behind():
    blocks, res = run_case([{}, {}, {"blocks": 1}], ant_faults=[
        {"slot": 0, "block": 2, "kind": "omit", "count": 4},
        {"slot": 1, "block": 3, "kind": "insert", "where": "before", "tag_slot": 1, "blk": 0},
        {"slot": 1, "block": 3, "kind": "insert", "where": "after", "tag_slot": 0, "blk": 1},
        {"slot": 2, "block": 0, "kind": "insert", "where": "before", "tag_slot": 2, "blk": 4}])
    # four packets gone: (0,2) (0,3) (1,0) (1,1), so (1,2) is ahead
    assert blocks == [(0, 0, 0), (0, 1, 0), (0, 2, 1), (0, 3, 1), (1, 0, 1), (1, 1, 1), (1, 2, 0), (1, 3, 0),
                      (2, 0, 0)]
    assert res.counters["ERR_ANT"] == 4
    erased = [r for r in res.llr if r[1] >> 8]
    assert len(erased) == 4 * 2 * 16 and all(r[3] == 0 for r in erased)


def test_chn_faults():
    blocks, res = run_case([{"blocks": 1}, {"blocks": 1}, {"blocks": 1}, {"blocks": 1}], chn_faults=[
        {"slot": 0, "kind": "short", "beats": 10},
        {"slot": 1, "kind": "insert", "where": "after", "tag_slot": 0, "beats": 3},
        {"slot": 2, "kind": "omit"}])
    assert blocks == [(0, 0, 1), (1, 0, 0), (2, 0, 1), (3, 0, 0)]
    assert res.counters["ERR_CHAN"] == 3
    assert [s[:2] for s in res.status] == [(1, 0), (3, 0)]


def test_rejected_push_takes_no_tag():
    blocks, res = run_case([{"blocks": 1}, {"blocks": 1}], rejects=[{"before": 1, "set": {"cp": 33}}])
    assert [b[0] for b in blocks] == [0, 1]
    assert res.counters["ERR_DESC"] == 1 and res.rejected == [False, True, False]


def test_hang_is_reported():
    with pytest.raises(tlm.CaseError):
        run_case([{}], ant_faults=[{"slot": 0, "block": 3, "kind": "omit"}])
