"""Radio-unit frames, the combiner and the distributed cases."""

import glob
import json
import os
import sys

import numpy as np
import pytest

from bzmodel import arith as A
from bzmodel import ru

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import gen_ru  # noqa: E402

DIST_CASES = sorted(glob.glob(os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "dist_*.json")))


def _random_g_mantissas(rng, n):
    e = rng.integers(0, 32, n)
    m_re = np.concatenate([rng.integers(0, 1 << 17, (n, 8)), rng.integers(-(1 << 17), 1 << 17, (n, 28))], axis=1)
    m_im = np.concatenate([np.zeros((n, 8), dtype=np.int64), rng.integers(-(1 << 17), 1 << 17, (n, 28))], axis=1)
    return e, m_re, m_im


def _word(words, k):
    return sum(int(w) << (64 * j) for j, w in enumerate(words[18 * k:18 * (k + 1)]))


def _bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def test_g_word_layout():
    rng = np.random.default_rng(1)
    n = 12
    e, m_re, m_im = _random_g_mantissas(rng, n)
    m_re[0, :8] = (1 << 17) - 1
    m_re[1, 8:] = -(1 << 17)
    m_im[2, 8:] = (1 << 17) - 1
    words = ru.pack_words(ru.KIND_G, e, m_re, m_im)
    assert len(words) == 18 * n
    assert all(0 <= w < 1 << 64 for w in words)
    for k in range(n):
        w = _word(words, k)
        assert w >> 1152 == 0
        assert _bits(w, 4, 0) == e[k]
        assert _bits(w, 7, 5) == 0
        for u in range(8):
            assert _bits(w, 17 * u + 24, 17 * u + 8) == m_re[k, u]
        for o in range(28):
            assert _signed(_bits(w, 36 * o + 161, 36 * o + 144), 18) == m_re[k, 8 + o]
            assert _signed(_bits(w, 36 * o + 179, 36 * o + 162), 18) == m_im[k, 8 + o]
    got_re, got_im, got_e = ru.unpack_words(ru.KIND_G, words)
    assert np.array_equal(got_re, m_re) and np.array_equal(got_im, m_im) and np.array_equal(got_e, e)


def test_g_word_ignores_spare_bits():
    rng = np.random.default_rng(2)
    e, m_re, m_im = _random_g_mantissas(rng, 4)
    words = ru.pack_words(ru.KIND_G, e, m_re, m_im)
    for k in range(4):
        words[18 * k] |= 0xE0
    got_re, got_im, got_e = ru.unpack_words(ru.KIND_G, words)
    assert np.array_equal(got_re, m_re) and np.array_equal(got_im, m_im) and np.array_equal(got_e, e)


def test_z_word_layout():
    rng = np.random.default_rng(9)
    n = 12
    e = rng.integers(0, 32, n)
    m_re = rng.integers(-(1 << 17), 1 << 17, (n, 8))
    m_im = rng.integers(-(1 << 17), 1 << 17, (n, 8))
    m_re[0] = -(1 << 17)
    m_im[1] = (1 << 17) - 1
    words = ru.pack_words(ru.KIND_Z, e, m_re, m_im)
    assert len(words) == 5 * n
    for k in range(n):
        w = sum(int(x) << (64 * j) for j, x in enumerate(words[5 * k:5 * (k + 1)]))
        assert w >> 296 == 0
        assert _bits(w, 4, 0) == e[k]
        assert _bits(w, 7, 5) == 0
        for u in range(8):
            assert _signed(_bits(w, 36 * u + 25, 36 * u + 8), 18) == m_re[k, u]
            assert _signed(_bits(w, 36 * u + 43, 36 * u + 26), 18) == m_im[k, u]
    got_re, got_im, got_e = ru.unpack_words(ru.KIND_Z, words)
    assert np.array_equal(got_re, m_re) and np.array_equal(got_im, m_im) and np.array_equal(got_e, e)


def test_z_exponent_is_smallest_per_subcarrier():
    rng = np.random.default_rng(10)
    n = 40
    scale = rng.integers(0, 40, n)
    z_re = (rng.integers(-(1 << 11), 1 << 11, (n, 8)) << scale[:, None]) >> 4
    z_im = (rng.integers(-(1 << 11), 1 << 11, (n, 8)) << scale[:, None]) >> 4
    z_re[:4], z_im[:4] = 0, 0
    z_re[0, 2] = -(1 << 18)
    z_im[1, 5] = (1 << 19) - 1
    z_re[2, 7] = (1 << 17) - 1
    e = ru.z_exponents(z_re, z_im)
    for k in range(n):
        assert all(-(1 << 17) <= A.rnd(int(x), int(e[k])) < 1 << 17 for x in list(z_re[k]) + list(z_im[k]))
        if e[k] > 0:
            assert not all(-(1 << 17) <= A.rnd(int(x), int(e[k]) - 1) < 1 << 17
                           for x in list(z_re[k]) + list(z_im[k]))
    assert list(e[:4]) == [1, 3, 0, 0]
    assert len(set(int(x) for x in e)) > 10


def _fits_at(d, o_re, o_im, e):
    ok = all(0 <= A.rnd(int(x), e) < 1 << 17 for x in d)
    return ok and all(-(1 << 17) <= A.rnd(int(x), e) < 1 << 17 for x in list(o_re) + list(o_im))


def test_g_exponent_is_smallest_per_subcarrier():
    rng = np.random.default_rng(3)
    n = 40
    scale = rng.integers(0, 40, n)
    diag = (rng.integers(0, 1 << 12, (n, 8)) << scale[:, None]) >> 6
    off_re = ((rng.integers(-(1 << 11), 1 << 11, (n, 28)) << scale[:, None]) >> 6)
    off_im = ((rng.integers(-(1 << 11), 1 << 11, (n, 28)) << scale[:, None]) >> 6)
    # rounding carries out of the field, an off-diagonal at the negative end,
    # an off-diagonal larger than every diagonal and an all-zero subcarrier
    diag[:4], off_re[:4], off_im[:4] = 0, 0, 0
    diag[0, 3] = (1 << 18) - 1
    off_re[1, 5] = -(1 << 20)
    diag[2] = 5
    off_im[2, 7] = (1 << 21) - 3
    ent_re = np.concatenate([diag, off_re], axis=1)
    ent_im = np.concatenate([np.zeros_like(diag), off_im], axis=1)
    e = ru.g_exponents(ent_re, ent_im)
    for k in range(n):
        assert _fits_at(diag[k], off_re[k], off_im[k], int(e[k]))
        if e[k] > 0:
            assert not _fits_at(diag[k], off_re[k], off_im[k], int(e[k]) - 1)
    assert list(e[:4]) == [2, 3, 5, 0]
    assert len(set(int(x) for x in e)) > 10


def test_g_exponent_above_field():
    ent_re = np.zeros((2, 36), dtype=np.int64)
    ent_re[1, 0] = 1 << 49
    with pytest.raises(ru.tlm.CaseError):
        ru.g_exponents(ent_re, np.zeros_like(ent_re))


def test_combine_aligns_each_subcarrier():
    rng = np.random.default_rng(4)
    n = 16
    frames = []
    for _ in range(ru.NRU):
        e, m_re, m_im = _random_g_mantissas(rng, n)
        frames.append((m_re, m_im, rng.integers(0, 8, n) + e % 4))
    c_re, c_im, top = ru.combine(frames)
    for k in range(n):
        big = max(int(f[2][k]) for f in frames)
        assert top[k] == big
        for i in range(36):
            assert c_re[k, i] == sum(A.rnd(int(f[0][k, i]), big - int(f[2][k])) for f in frames)
            assert c_im[k, i] == sum(A.rnd(int(f[1][k, i]), big - int(f[2][k])) for f in frames)


def _faded_channel(rng, n, fade_db):
    h = (rng.normal(size=(n, 64, 8)) + 1j * rng.normal(size=(n, 64, 8))) * 500
    h[:, :, 7] *= 0.1
    h[n // 2] *= 10 ** (-fade_db / 20)
    return np.round(h.real).astype(np.int64), np.round(h.imag).astype(np.int64)


def test_faded_subcarrier_keeps_its_precision():
    # A user 20 dB down on a subcarrier faded by 30 dB must keep the precision
    # of that subcarrier's own largest entry
    rng = np.random.default_rng(5)
    n = 8
    h_re, h_im = _faded_channel(rng, n, 30)
    frames = []
    exact_re = 0
    exact_im = 0
    for r in range(ru.NRU):
        ent_re, ent_im = ru.partial_gram(h_re, h_im, r)
        exact_re, exact_im = exact_re + ent_re, exact_im + ent_im
        words, _ = ru.g_frame(ent_re, ent_im, 0)
        assert len(words) == 1 + 18 * n
        assert ru.split_header(words[0]) == dict(kind=ru.KIND_G, tag=0, blk=0, exp=0, zero=0)
        frames.append(ru.received(ru.KIND_G, words))
    c_re, c_im, e = ru.combine(frames)
    got_re = c_re << e[:, None]
    got_im = c_im << e[:, None]
    for k in range(n):
        top = np.max(exact_re[k, :8])
        assert np.max(np.abs(got_re[k] - exact_re[k])) <= top * 2.0 ** -13
        assert np.max(np.abs(got_im[k] - exact_im[k])) <= top * 2.0 ** -13
        assert abs(got_re[k, 7] - exact_re[k, 7]) <= exact_re[k, 7] * 2.0 ** -6
    assert e[n // 2] <= np.min(np.delete(e, n // 2)) - 6


def _streams(words_per_unit):
    streams = []
    for frames in words_per_unit:
        beats = []
        for words in frames:
            beats.extend((int(i == len(words) - 1), w) for i, w in enumerate(words))
        streams.append(beats)
    return streams


def _one_slot(seed, n=64, blocks=2):
    case = dict(seed=seed, defaults=dict(n=n, cp=n // 8, passes=2, blocks=blocks, mask=255, mod=1, snr_db=10),
                slots=[{}], ru=dict(gap_pct=0))
    slots, data, pushes, units, streams, res, opts = gen_ru.build(case)
    return pushes, [[f.words for f in frames] for frames in units], res


def test_header_exponent_not_used():
    pushes, frames, res = _one_slot(6)
    assert all(ru.split_header(words[0])["exp"] == 0 for unit in frames for words in unit)
    frames[2][0][0] |= 9 << 16
    frames[1][1][0] |= 31 << 16
    again = ru.run(pushes, _streams(frames))
    assert again.llr == res.llr and again.counters == res.counters


def test_z_frames_align_per_subcarrier():
    # One unit reports its z 2^9 larger on half the subcarriers, so the
    # subcarriers align at different exponents and the sums stay exact
    pushes, frames, res = _one_slot(11)
    n = 64
    for b in (1, 2):
        words = frames[3][b]
        m_re, m_im, e = ru.received(ru.KIND_Z, words)
        e = e + np.where(np.arange(n) % 2 == 1, 9, 0)
        frames[3][b] = [words[0]] + ru.pack_words(ru.KIND_Z, e, m_re, m_im)
        parts = [ru.received(ru.KIND_Z, frames[r][b]) for r in range(ru.NRU)]
        c_re, c_im, top = ru.combine(parts)
        for k in (0, 1, 17):
            big = max(int(p[2][k]) for p in parts)
            assert top[k] == big
            for u in range(8):
                assert c_re[k, u] == sum(A.rnd(int(p[0][k, u]), big - int(p[2][k])) for p in parts)
    again = ru.run(pushes, _streams(frames))
    assert not any(b["erased"] for b in again.blocks)
    assert again.llr != res.llr


def test_g_frame_length_is_checked():
    pushes, frames, res = _one_slot(7)
    for cut in (1, 18):
        short = [list(map(list, f)) for f in frames]
        del short[1][0][-1 - cut:-1]
        out = ru.run(pushes, _streams(short))
        assert out.counters["RU_FRAME1"] == 1
        assert all(b["erased"] for b in out.blocks)
        assert sum(out.counters["RU_LATE%d" % r] for r in range(ru.NRU)) == 0


def test_every_unit_misses_the_first_frame():
    # Units 0 to 2 begin with later frames, unit 3 only in the third slot
    case = dict(seed=8, defaults=dict(n=64, cp=8, passes=1, blocks=2, mask=255, mod=0, snr_db=10),
                slots=[{}, {}, {}], ru=dict(gap_pct=0),
                ru_faults=[dict(unit=0, slot=0, frame="g", kind="omit"),
                           dict(unit=1, slot=0, frame="g", kind="omit"),
                           dict(unit=1, slot=0, frame=0, kind="omit"),
                           dict(unit=2, slot=0, kind="omit_slot"),
                           dict(unit=3, slot=0, kind="omit_slot"),
                           dict(unit=3, slot=1, kind="omit_slot")])
    _, _, _, units, _, res, _ = gen_ru.build(case)
    assert [res.counters["RU_LATE%d" % r] for r in range(ru.NRU)] == [1, 2, 3, 6]
    assert [res.counters["RU_FRAME%d" % r] for r in range(ru.NRU)] == [0, 0, 0, 0]
    assert [b["erased"] for b in res.blocks] == [True, True, True, True, False, False]
    assert len(res.status) == 2
    # Unit 3 comes back once the second slot has surely timed out, and the
    # others' first frame of the third slot waits for it
    gate = units[3][0].gate
    assert units[3][0].key == ("g", 2, 0) and gate[1] == ("z", 1, 1) and gate[3] == 4 * 600
    for r in range(3):
        nxt = next(f for f in units[r] if f.key == ("g", 2, 0))
        assert nxt.gate[:2] == (3, ("g", 2, 0))


def _two_slots(faults):
    case = dict(seed=10, defaults=dict(n=64, cp=8, passes=1, blocks=3, mask=255, mod=0, snr_db=10),
                slots=[{}, {"blocks": 1}], ru=dict(gap_pct=0), ru_faults=faults)
    _, _, _, _, _, res, _ = gen_ru.build(case)
    return res


@pytest.mark.parametrize("slot, tag, blk", [(0, 0, 3), (0, 0, 9), (0, 1, 1), (1, 1, 4)])
def test_block_index_checked_against_the_tagged_slot(slot, tag, blk):
    # The awaited slot has 3 blocks and the next one 1 block
    res = _two_slots([dict(unit=2, slot=slot, frame="g", kind="bad_header", header_kind=1, tag=tag, blk=blk,
                           beats=1)])
    assert [res.counters["RU_FRAME%d" % r] for r in range(ru.NRU)] == [0, 0, 1, 0]
    assert [res.counters["RU_LATE%d" % r] for r in range(ru.NRU)] == [0, 0, 0, 0]
    assert not any(b["erased"] for b in res.blocks)


@pytest.mark.parametrize("blk", [2, 9])
def test_stale_frame_is_no_framing_error(blk):
    # A z header of the slot before the awaited one is stale, even with a
    # block index that is not below either slot's block count
    res = _two_slots([dict(unit=1, slot=1, frame=0, kind="bad_header", header_kind=1, tag=0, blk=blk)])
    assert (1, 5, "stale, discarded") in res.frame_log
    assert sum(res.counters["RU_FRAME%d" % r] for r in range(ru.NRU)) == 0
    assert sum(res.counters["RU_LATE%d" % r] for r in range(ru.NRU)) == 0
    assert not any(b["erased"] for b in res.blocks)


def _timing(tmp_path, case):
    slots, data, pushes, units, streams, res, opts = gen_ru.build(case)
    gen_ru.write(str(tmp_path), slots, pushes, units, streams, res, opts, case)
    with open(tmp_path / "timing.txt") as f:
        return units, res, [line.split() for line in f]


def test_dribble_waits_for_the_tail_gate(tmp_path):
    case = dict(seed=9, defaults=dict(n=64, cp=8, passes=1, blocks=2, mask=255, mod=0, snr_db=10),
                slots=[{}, {}],
                ru_faults=[dict(unit=3, slot=0, frame=0, kind="delay"),
                           dict(unit=0, slot=0, frame=0, kind="dribble", every=8, cycles=300,
                                until=dict(unit=3, slot=1, frame="g", cycles=1800)),
                           dict(unit=0, slot=1, frame="g", kind="counted_late")])
    units, res, lines = _timing(tmp_path, case)
    dribble = [w for w in lines if w[0] == "dribble"]
    assert dribble == [["dribble", "0", "1", "8", "300", "3", "3", "0", "1800"]]
    assert units[3][3].key == ("g", 1, 0)
    # the counted frame is late for the model and holds the others' next frame
    assert res.counters["RU_LATE0"] == 1 and res.counters["RU_LATE3"] == 1
    assert units[1][4].gate[:2] == (0, ("g", 1, 0))
    assert [b["erased"] for b in res.blocks] == [True, False, True, True]


def test_dribble_pause_must_stay_under_the_timeout():
    case = dict(seed=9, defaults=dict(n=64, cp=8, passes=1, blocks=1, mask=255, mod=0, snr_db=10),
                slots=[{}], ru_faults=[dict(unit=0, slot=0, frame=0, kind="dribble", cycles=600)])
    with pytest.raises(ValueError):
        gen_ru.build(case)


def test_bounds_follow_the_interface_formula(tmp_path):
    case = dict(seed=9, defaults=dict(n=128, cp=8, passes=1, blocks=2, mask=255, mod=0, snr_db=10),
                slots=[{}, {"n": 64}], ru=dict(late_timeout=900),
                bounds=[dict(rise=1, **{"from": "header"}, slot=0, frame=1),
                        dict(rise=5, **{"from": "header"}, slot=1, frame="g", timer="show"),
                        dict(rise=6, **{"from": "header"}, slot=1, frame=0, timer="show", min="timeout"),
                        dict(rise=7, **{"from": "header"}, slot=1, frame=0, timer="show", min=100),
                        dict(rise=2, **{"from": "rise"}, slot=1),
                        dict(rise=3, **{"from": "rise"}, slot=1, min="timeout"),
                        dict(rise=4, **{"from": "rise"}, slot=1, min="hold")])
    _, _, lines = _timing(tmp_path, case)
    wait = 18 * 128 + 1 + 900
    assert ["bound_header", "0", "1", "1", "1", str(wait), str(wait + 3 + gen_ru.PORT_SLACK)] in lines
    assert ["bound_header", "1", "0", "0", "5", "0", str(900 + 2 + gen_ru.PORT_SLACK)] in lines
    assert ["bound_header", "1", "1", "0", "6", "900", str(900 + 2 + gen_ru.PORT_SLACK)] in lines
    assert ["bound_header", "1", "1", "0", "7", "100", str(900 + 2 + gen_ru.PORT_SLACK)] in lines
    wait = 18 * 64 + 1 + 900
    assert ["bound_rise", "2", "0", str(8 + wait + 3)] in lines
    assert ["bound_rise", "3", "900", str(8 + wait + 3)] in lines
    assert ["bound_rise", "4", str(wait), str(8 + wait + 3)] in lines


def test_units_return_with_the_last_frame():
    case = dict(seed=9, defaults=dict(n=64, cp=8, passes=1, blocks=2, mask=255, mod=0, snr_db=10),
                slots=[{}, {}, {}],
                ru_faults=[dict(unit=r, slot=1, kind="omit_slot", **{"return": "with_last"}) for r in (1, 2, 3)])
    _, _, _, units, _, res, _ = gen_ru.build(case)
    assert [res.counters["RU_LATE%d" % r] for r in range(ru.NRU)] == [0, 3, 3, 3]
    for r in (1, 2, 3):
        nxt = next(f for f in units[r] if f.key == ("g", 2, 0))
        assert nxt.gate == (0, ("z", 1, 1), 0, gen_ru.GATE_GUARD)


def test_inactive_users_at_full_scale():
    case = dict(seed=9, defaults=dict(n=64, cp=8, passes=1, blocks=1, mask=63, mod=0, snr_db=10,
                                      inactive_full=True), slots=[{}])
    _, data, _, _, _, res, _ = gen_ru.build(case)
    from bzmodel import channel as C
    for u in (6, 7):
        assert np.all(data[0].h_re[:, :, u] == C.H_LIMIT) and np.all(data[0].h_im[:, :, u] == -C.H_LIMIT - 1)
    assert not np.all(data[0].h_re[:, :, 0] == C.H_LIMIT)
    assert not res.blocks[0]["erased"]


@pytest.mark.parametrize("path", DIST_CASES, ids=lambda p: os.path.splitext(os.path.basename(p))[0])
def test_dist_case_files_reproduce(path, tmp_path):
    with open(path) as f:
        case = json.load(f)
    case["_path"] = path
    slots, data, pushes, units, streams, res, opts = gen_ru.build(case)
    gen_ru.write(str(tmp_path), slots, pushes, units, streams, res, opts, case)
    read = []
    for r in range(ru.NRU):
        with open(tmp_path / ("ru%d.txt" % r)) as f:
            read.append([(int(last), int(data, 16)) for last, data in (line.split() for line in f)])
    again = ru.run(pushes, read, {(r, j) for r in range(ru.NRU) for j, fr in enumerate(units[r]) if fr.late})
    assert again.llr == res.llr and again.counters == res.counters
    with open(tmp_path / "llr.txt") as f:
        assert len(f.readlines()) == len(res.llr)
    damaged = {(int(f["unit"]), gen_ru.fault_key(f)) for f in case.get("ru_faults", [])
               if f["kind"] in ("drop_beat", "extra_beat", "length")}
    for r in range(ru.NRU):
        for frame in units[r]:
            head = ru.split_header(frame.words[0])
            if frame.key[0] == "bad":
                continue
            assert head["exp"] == 0
            if (r, frame.key) not in damaged:
                assert len(frame.words) == 1 + ru.payload_beats(head["kind"], res.slots[frame.key[1]].n)
