"""Framing and tag rules, queue, limit tables, status FIFO, counters and reset at the ports."""

import numpy as np
import pytest

from pcmodel import channel as CH
from pcmodel import fmt as F
from pcmodel import tlm

N = 64
CHN_BEATS = 64 * N


def desc(blocks=2, ncode=0, mask=0xFF, alpha=1000):
    return F.Desc(ncode=ncode, blocks=blocks, mask=mask, alpha=alpha)


def push(model, d=None):
    d = d or desc()
    return model.push(d.size_word(), d.alpha_word())


CHANNEL = CH.Channel(np.random.default_rng(1), N)
CHANNEL_WORDS = F.channel_beats(CHANNEL.h_re, CHANNEL.h_im)


def send_chn(model, tag, count=CHN_BEATS, tlast=True, n=N):
    words = CHANNEL_WORDS if n == N else [0] * (64 * n)
    words = (words + [0] * count)[:count]
    beats = [(0, w) for w in words]
    if tlast and count:
        beats[-1] = (1, beats[-1][1])
    model.chn(tag, beats)


def send_sym(model, tag, block, count=N, tlast=True, value=0x1000):
    word = sum((value | (value << 16)) << (32 * u) for u in range(8))
    beats = [(0, word)] * count
    if tlast and count:
        beats[-1] = (1, word)
    model.sym((tag << 4) | block, beats)


def packets(model):
    """(tuser, erased flags) per output packet."""
    out, cur = [], []
    for line in model.ant:
        if line == "reset":
            continue
        cur.append(line)
        if line[1]:
            out.append(((cur[0][0] & 0xFF), [tu >> 8 for tu, _, _ in cur], [w for _, _, w in cur]))
            cur = []
    assert not cur
    return out


def reg(model, addr):
    value, err = model.read(addr)
    assert err == 0
    return value


def fresh(pushes=2, blocks=2):
    model = tlm.Precoder()
    for a in range(F.NANT):
        assert model.write(F.R_LIMIT + 4 * a, 1000) == 0
    model.write(F.R_LIMIT_COMMIT, 1)
    for _ in range(pushes):
        assert push(model, desc(blocks)) == 0
    return model


def test_good_slot_and_blocks():
    model = fresh(1)
    send_chn(model, 0)
    send_sym(model, 0, 0)
    send_sym(model, 0, 1)
    pk = packets(model)
    assert [p[0] for p in pk] == [0x00, 0x01]
    assert all(len(p[1]) == 8 * N and not any(p[1]) for p in pk)
    assert any(w for w in pk[0][2])
    assert [(s.tag, s.erased) for s in model.status] == [(0, 0)]
    assert reg(model, F.R_BLOCKS_DONE) == 2 and reg(model, F.R_ERR_CHN) == 0 and reg(model, F.R_ERR_SYM) == 0
    assert model.slots[0].prep.power_bound_holds()


def test_chn_one_beat_erase_packet():
    model = fresh(1)
    send_chn(model, 0, count=1)
    send_sym(model, 0, 0)
    send_sym(model, 0, 1)
    assert reg(model, F.R_ERR_CHN) == 1
    assert [(s.tag, s.erased, s.bm) for s in model.status] == [(0, 1, 0)]
    assert model.slots[0].tag == 0 and model.slots[0].erased
    pk = packets(model)
    assert len(pk) == 2 and all(all(p[1]) and not any(p[2]) and len(p[1]) == 8 * N for p in pk)
    assert reg(model, F.R_CLAMP) == 0 and reg(model, F.R_OUT_SAT) == 0


def test_chn_short_and_long():
    model = fresh(3)
    send_chn(model, 0, count=CHN_BEATS - 8)
    send_chn(model, 1, count=CHN_BEATS + 8)
    send_chn(model, 2)
    assert reg(model, F.R_ERR_CHN) == 2
    assert [(s.tag, s.erased) for s in model.status] == [(0, 1), (1, 1), (2, 0)]


def test_chn_missing_tlast_swallows_the_next_packet():
    model = fresh(3)
    send_chn(model, 0, tlast=False)
    send_chn(model, 1)
    send_chn(model, 1)
    assert reg(model, F.R_ERR_CHN) == 1
    assert [(s.tag, s.erased) for s in model.status] == [(0, 1), (1, 0)]


def test_chn_tag_ahead_and_behind():
    model = fresh(4)
    send_chn(model, 2)
    assert reg(model, F.R_ERR_CHN) == 1
    assert [(s.tag, s.erased) for s in model.status] == [(0, 1), (1, 1), (2, 0)]
    assert [(s.tag, s.erased) for s in model.slots] == [(0, True), (1, True), (2, False)]
    assert reg(model, F.R_STATUS) == 0
    send_chn(model, 1)
    assert reg(model, F.R_ERR_CHN) == 2
    send_chn(model, 3)
    assert [(s.tag, s.erased) for s in model.status][-1] == (3, 0)


def test_chn_ahead_waits_for_its_descriptor():
    model = fresh(1)
    send_chn(model, 1)
    assert [(s.tag, s.erased) for s in model.status] == [(0, 1)] and not model.idle()
    assert reg(model, F.R_QUEUE) == 0x10 and reg(model, F.R_ERR_CHN) == 1
    push(model)
    assert [(s.tag, s.erased) for s in model.slots] == [(0, True), (1, False)] and model.idle()


@pytest.mark.parametrize("tag", [4, 5, 6])
def test_chn_ahead_of_a_full_queue(tag):
    model = fresh(4, blocks=1)
    assert push(model) == 1
    send_chn(model, tag)
    assert [(s.tag, s.erased) for s in model.status] == [(t, 1) for t in range(4)]
    assert reg(model, F.R_QUEUE) == 0x40 and reg(model, F.R_ERR_CHN) == 1
    for _ in range(4, tag + 1):
        assert push(model) == 0
    assert [(s.tag, s.erased) for s in model.slots] == [(t, t < tag) for t in range(tag + 1)]
    assert reg(model, F.R_ERR_CHN) == 1 and reg(model, F.R_QUEUE) == (tag + 1) << 4
    for t in range(tag + 1):
        send_sym(model, t, 0)
    pk = packets(model)
    assert [p[0] for p in pk] == [t << 4 for t in range(tag + 1)]
    assert [all(p[1]) for p in pk] == [t < tag for t in range(tag + 1)]
    assert model.idle()


def test_sym_block_index_ahead_behind_and_past_count():
    model = fresh(1, blocks=4)
    send_chn(model, 0)
    send_sym(model, 0, 2)
    assert reg(model, F.R_BLK_SKIP) == 2 and reg(model, F.R_ERR_SYM) == 1
    send_sym(model, 0, 1)
    send_sym(model, 0, 5)
    assert reg(model, F.R_ERR_SYM) == 3
    send_sym(model, 0, 3)
    assert [p[0] for p in packets(model)] == [0x02, 0x03]
    assert reg(model, F.R_BLOCKS_DONE) == 2


def test_sym_tag_ahead_ends_slots_and_behind_is_discarded():
    model = fresh(3, blocks=3)
    for tag in range(3):
        send_chn(model, tag)
    send_sym(model, 0, 0)
    send_sym(model, 2, 0)
    assert reg(model, F.R_BLK_SKIP) == 2 + 3 and reg(model, F.R_ERR_SYM) == 1
    send_sym(model, 1, 1)
    send_sym(model, 0, 2)
    assert reg(model, F.R_ERR_SYM) == 3
    assert [p[0] for p in packets(model)] == [0x00, 0x20]


def test_sym_waits_for_its_slot():
    model = fresh(2)
    send_sym(model, 0, 0)
    assert packets(model) == [] and not model.idle()
    send_chn(model, 0)
    assert [p[0] for p in packets(model)] == [0x00]


def test_sym_wrong_length():
    model = fresh(1, blocks=3)
    send_chn(model, 0)
    send_sym(model, 0, 0, count=N - 10)
    send_sym(model, 0, 1, count=N + 3)
    send_sym(model, 0, 2)
    pk = packets(model)
    assert [p[0] for p in pk] == [0x00, 0x01, 0x02]
    assert [sum(p[1]) for p in pk] == [1, 1, 0] and pk[0][1][-1] == 1 and pk[1][1][-1] == 1
    assert all(len(p[2]) == 8 * N for p in pk)
    # the subcarriers that did not arrive are zero
    assert not any(pk[0][2][8 * (N - 10):]) and any(pk[0][2][:8 * (N - 10)])
    assert pk[1][2] == pk[2][2]
    assert reg(model, F.R_ERR_SYM) == 2


def test_sym_missing_tlast_discards_through_the_next():
    model = fresh(1, blocks=3)
    send_chn(model, 0)
    send_sym(model, 0, 0, tlast=False)
    send_sym(model, 0, 1)
    send_sym(model, 0, 2)
    assert [p[0] for p in packets(model)] == [0x00, 0x02]
    assert reg(model, F.R_ERR_SYM) == 2 and reg(model, F.R_BLK_SKIP) == 1


def test_masked_symbols_are_ignored():
    model = fresh(0)
    push(model, desc(2, mask=0x0F))
    send_chn(model, 0)
    send_sym(model, 0, 0, value=0x1000)
    base = packets(model)[0][2]
    word = sum(((0x1000 if u < 4 else 0x7777) | ((0x1000 if u < 4 else 0x1234) << 16)) << (32 * u) for u in range(8))
    beats = [(0, word)] * (N - 1) + [(1, word)]
    model.sym(0x01, beats)
    assert packets(model)[1][2] == base


def test_queue_full_and_refused_descriptors():
    model = fresh(0)
    assert [push(model) for _ in range(5)] == [0, 0, 0, 0, 1]
    assert reg(model, F.R_QUEUE) == 4 | (4 << 4) | (1 << 16)
    for bad in (desc(ncode=3), desc(blocks=0), desc(blocks=15)):
        model2 = fresh(0)
        assert push(model2, bad) == 1
        assert reg(model2, F.R_ERR_DESC) == 1 and reg(model2, F.R_QUEUE) == 0
        assert reg(model2, F.R_IRQ_STATUS) & (1 << F.IRQ_DESC_ERR)
    assert reg(model, F.R_ERR_DESC) == 1
    send_chn(model, 0)
    assert reg(model, F.R_QUEUE) == 3 | (4 << 4)


def test_limit_zero_refused_and_tables():
    model = tlm.Precoder()
    assert reg(model, F.R_LIMIT + 8) == 0xFFFF and reg(model, F.R_LIMIT_CUR + 8) == 0xFFFF
    assert model.write(F.R_LIMIT + 8, 0) == 1
    assert model.write(F.R_LIMIT + 8, 0x10000) == 1
    assert reg(model, F.R_LIMIT + 8) == 0xFFFF and reg(model, F.R_ERR_DESC) == 2
    assert model.write(F.R_LIMIT + 8, 0x12345) == 0
    assert reg(model, F.R_LIMIT + 8) == 0x2345 and reg(model, F.R_LIMIT_CUR + 8) == 0xFFFF
    model.write(F.R_LIMIT_COMMIT, 0)
    assert reg(model, F.R_LIMIT_CUR + 8) == 0x2345
    assert model.write(F.R_LIMIT_CUR + 8, 5) == 0 and reg(model, F.R_LIMIT_CUR + 8) == 0x2345


def test_commit_applies_from_the_next_beta_step():
    model = fresh(3)
    send_chn(model, 0)
    for a in range(F.NANT):
        model.write(F.R_LIMIT + 4 * a, 500)
    assert model.slots[0].limits == [1000] * F.NANT
    send_chn(model, 1)
    assert model.slots[1].limits == [1000] * F.NANT
    model.write(F.R_LIMIT_COMMIT, 1)
    send_chn(model, 2)
    assert model.slots[2].limits == [500] * F.NANT
    b1, b2 = model.slots[1].prep.beta, model.slots[2].prep.beta
    assert b2["bm"] * 2.0 ** b2["be"] < b1["bm"] * 2.0 ** b1["be"]


def test_commit_meeting_a_beta_step():
    model = fresh(3)
    for a in range(F.NANT):
        model.write(F.R_LIMIT + 4 * a, 700)
    model.commit_sync(1)
    send_chn(model, 0)
    send_chn(model, 1)
    send_chn(model, 2)
    assert [s.limits[0] for s in model.slots] == [1000, 1000, 700]
    assert reg(model, F.R_LIMIT_CUR) == 700
    with pytest.raises(tlm.ScriptError):
        model.commit_sync(2)


def test_status_fifo_overflow_and_pop():
    model = fresh(0, blocks=1)
    model.hold_status(True)
    for tag in range(6):
        push(model, desc(1))
        send_chn(model, tag, count=1)
        send_sym(model, tag, 0)
    assert reg(model, F.R_STATUS_OVF) == 2 and model.dropped == 2
    assert [(s.tag, s.erased) for s in model.status] == [(0, 1), (1, 1), (2, 1), (3, 1)]
    assert reg(model, F.R_STATUS) == (0 << 8) | (1 << 12) | (4 << 16) | (1 << 31)
    assert reg(model, F.R_IRQ_STATUS) & (1 << F.IRQ_STATUS_OVF)
    model.write(F.R_STATUS_POP, 1)
    assert reg(model, F.R_STATUS) >> 8 & 0xF == 1 and reg(model, F.R_STATUS) >> 16 & 0x7 == 3
    push(model, desc(1))
    send_chn(model, 6)
    assert [s.tag for s in model.status][-1] == 6 and reg(model, F.R_STATUS_OVF) == 2
    e = model.fifo[-1]
    for _ in range(3):
        model.pop()
    assert reg(model, F.R_STATUS_BETA) == e.bm | ((e.be & 0xFF) << 16)
    model.pop()
    assert model.pop() is None and reg(model, F.R_STATUS) == 0 and reg(model, F.R_STATUS_BETA) == 0


def test_counters_saturate_and_clear():
    model = tlm.Precoder()
    for _ in range(0x10002):
        model.push(0x3, 0)
    assert reg(model, F.R_ERR_DESC) == 0xFFFF
    assert reg(model, F.R_IRQ_STATUS) & (1 << F.IRQ_CNT_SAT)
    model.write(F.R_IRQ_STATUS, 0xFF)
    model.push(0x3, 0)
    irq = reg(model, F.R_IRQ_STATUS)
    assert irq & (1 << F.IRQ_DESC_ERR) and not irq & (1 << F.IRQ_CNT_SAT)
    model.write(F.R_ERR_DESC, 0)
    assert reg(model, F.R_ERR_DESC) == 0
    model.push(0x3, 0)
    assert reg(model, F.R_ERR_DESC) == 1


def test_out_sat_counts_parts():
    model = tlm.Precoder()
    push(model, desc(1))
    send_chn(model, 0)
    send_sym(model, 0, 0, value=0x7FFF)
    assert reg(model, F.R_OUT_SAT) > 0
    assert reg(model, F.R_OUT_SAT) == model.slots[0].out_sat <= 16 * 8 * N


def test_registers_and_reset():
    model = fresh(2)
    assert reg(model, F.R_ID) == 0x50430100
    assert model.read(0x0FC) == (0, 1) and model.write(0x0FC, 1) == 1
    assert model.write(F.R_ID, 5) == 0 and reg(model, F.R_ID) == 0x50430100
    assert model.read(F.R_DESC_PUSH) == (0, 0)
    model.write(F.R_DESC_SIZE, 0xFFFFFFFF)
    assert reg(model, F.R_DESC_SIZE) == 0x00FF0F03
    model.write(F.R_IRQ_ENABLE, 0x1FF)
    assert reg(model, F.R_IRQ_ENABLE) == 0xFF
    send_chn(model, 0)
    model.reset()
    assert model.ant[-1] == "reset" and model.status[-1] == "reset"
    assert reg(model, F.R_QUEUE) == 0 and reg(model, F.R_LIMIT_CUR) == 0xFFFF and reg(model, F.R_IRQ_ENABLE) == 0
    assert reg(model, F.R_BLOCKS_DONE) == 0 and reg(model, F.R_DESC_SIZE) == 0
    push(model)
    send_chn(model, 0)
    assert model.slots[-1].tag == 0 and not model.slots[-1].erased
