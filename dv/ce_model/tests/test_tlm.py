"""Ingress framing, descriptor queue and registers on short packet sequences."""

import pytest

from cemodel import fmt as F
from cemodel import tlm

DESC = F.Desc(ncode=0, q=1, taps=4, m=2)
BEATS = 8 * 64


def push(model, desc=DESC):
    return model.push(desc.size_word(), desc.root_word(), desc.win_word())


def send(model, tag, block, count=BEATS, tlast=True):
    beats = [(0, 0)] * count
    if tlast:
        beats[-1] = (1, 0)
    model.packet((tag << 4) | block, beats)


def outcome(model):
    """(tag, erased) per slot and the error count."""
    return [(r.tag, r.erased) for r in model.slots], model.err_pil


def fresh(pushes=2):
    model = tlm.Estimator()
    for _ in range(pushes):
        assert push(model) == 0
    return model


def test_good_slot():
    model = fresh(1)
    send(model, 0, 0)
    send(model, 0, 1)
    assert outcome(model) == ([(0, False)], 0)
    assert len(model.chn) == 64 * 64 and model.chn[-1][1] == 1
    assert model.status == [(model.slots[0].noise_var, 0, 0)]


@pytest.mark.parametrize("count", [1, 100, BEATS - 1])
def test_early_tlast_in_a(count):
    model = fresh()
    send(model, 0, 0, count)
    assert outcome(model) == ([], 1)
    send(model, 0, 1)
    assert outcome(model) == ([(0, True)], 1)
    send(model, 1, 0)
    send(model, 1, 1)
    assert outcome(model) == ([(0, True), (1, False)], 1)
    assert model.chn[0] == (0, 1, 0)
    assert model.status[0] == (0, 0, 1)


def test_early_tlast_in_b():
    model = fresh()
    send(model, 0, 0)
    send(model, 0, 1, 17)
    assert outcome(model) == ([(0, True)], 1)


def test_missing_tlast_discards_through_the_next_one():
    model = fresh()
    send(model, 0, 0, tlast=False)
    assert outcome(model) == ([], 1)
    # the next packet's beats are still the tail of the bad one
    send(model, 7, 3, 5)
    assert model.err_pil == 1
    send(model, 0, 1)
    assert outcome(model) == ([(0, True)], 1)


def test_long_packet():
    model = fresh()
    send(model, 0, 0)
    send(model, 0, 1, BEATS + 9)
    assert outcome(model) == ([(0, True)], 1)


def test_b_without_a():
    model = fresh()
    send(model, 0, 1)
    assert outcome(model) == ([(0, True)], 1)
    assert model.queue[0][0] == 1


def test_a_again():
    model = fresh()
    send(model, 0, 0)
    send(model, 0, 0)
    send(model, 0, 1)
    assert outcome(model) == ([(0, False)], 1)


@pytest.mark.parametrize("block", [2, 3, 15])
def test_block_index_out_of_range(block):
    model = fresh(3)
    send(model, 0, block)
    send(model, 2, block, 4)
    assert outcome(model) == ([], 2)
    assert len(model.queue) == 3


@pytest.mark.parametrize("distance", [8, 12, 15])
def test_tag_behind(distance):
    model = fresh(1)
    send(model, distance, 0)
    assert outcome(model) == ([], 1)
    send(model, 0, 0)
    send(model, 0, 1)
    assert outcome(model) == ([(0, False)], 1)


def test_tag_seven_ahead_is_ahead():
    # distances 1 to 7 are ahead, so the model waits for the descriptor
    model = fresh(1)
    with pytest.raises(tlm.ScriptError):
        send(model, 7, 0)


@pytest.mark.parametrize("skip", [1, 2, 3])
def test_tag_ahead_erases_skipped_slots(skip):
    model = fresh(4)
    send(model, skip, 0)
    send(model, skip, 1)
    slots, errors = outcome(model)
    assert slots == [(t, True) for t in range(skip)] + [(skip, False)]
    assert errors == 1


def test_tag_ahead_from_mid_slot():
    model = fresh(2)
    send(model, 0, 0)
    send(model, 1, 0)
    send(model, 1, 1)
    assert outcome(model) == ([(0, True), (1, False)], 1)


def test_tag_ahead_onto_b_counts_twice():
    model = fresh(2)
    send(model, 1, 1)
    assert outcome(model) == ([(0, True), (1, True)], 2)


def test_tag_ahead_onto_short_a_counts_twice():
    model = fresh(2)
    send(model, 1, 0, 10)
    send(model, 1, 1)
    assert outcome(model) == ([(0, True), (1, True)], 2)


def test_packet_without_descriptor_stalls():
    model = tlm.Estimator()
    with pytest.raises(tlm.ScriptError):
        send(model, 0, 0)


def test_queue_full_and_field_refusals():
    model = tlm.Estimator()
    assert push(model, F.Desc(ncode=3)) == 1
    assert push(model, F.Desc(taps=0)) == 1
    assert push(model, F.Desc(taps=13)) == 1
    assert push(model, F.Desc(taps=12, m=3)) == 1
    assert push(model, F.Desc(taps=1, m=6)) == 1
    assert push(model, F.Desc(q=2)) == 1
    assert push(model, F.Desc(q=129)) == 1
    assert push(model, F.Desc(ncode=2, q=511, taps=48, m=4)) == 0
    assert push(model, F.Desc(ncode=2, q=511, taps=32, m=5)) == 0
    assert push(model, F.Desc(taps=12, m=2, t=255, mask=0)) == 0
    assert push(model, F.Desc(q=127, taps=1, m=3)) == 0
    assert push(model) == 1
    assert model.read(F.R_ERR_DESC) == 8
    assert model.read(F.R_QUEUE) == 4 | (4 << 4) | (1 << 16)
    assert model.read(F.R_IRQ_STATUS) == 1 << F.IRQ_DESC_ERR


def test_tags_wrap_and_skip_refused_pushes():
    model = tlm.Estimator()
    tags = []
    for i in range(20):
        if i == 5:
            assert push(model, F.Desc(q=4)) == 1
        assert push(model) == 0
        tags.append(model.queue[-1][0])
        send(model, tags[-1], 0)
        send(model, tags[-1], 1)
    assert tags == [i % 16 for i in range(20)]
    assert model.read(F.R_SLOTS_DONE) == 20
    assert model.read(F.R_QUEUE) == 4 << 4


def test_counter_saturates_and_sets_cnt_sat():
    model = tlm.Estimator()
    model.err_pil = F.COUNT_MAX - 1
    model._irq_pil(2)
    assert model.read(F.R_ERR_PIL) == F.COUNT_MAX
    assert model.read(F.R_IRQ_STATUS) & (1 << F.IRQ_CNT_SAT)
    model.write(F.R_IRQ_STATUS, 1 << F.IRQ_CNT_SAT)
    model._irq_pil(1)
    assert model.read(F.R_ERR_PIL) == F.COUNT_MAX
    assert not model.read(F.R_IRQ_STATUS) & (1 << F.IRQ_CNT_SAT)
    model.write(F.R_ERR_PIL, 0)
    assert model.read(F.R_ERR_PIL) == 0


def test_registers():
    model = tlm.Estimator()
    assert model.read(F.R_ID) == 0x43450100
    assert model.write(0x100, 5) == 1 and model.read(0x100) == 0
    assert model.write(F.R_ID, 5) == 0 and model.read(F.R_ID) == 0x43450100
    model.write(F.R_IRQ_ENABLE, 0xFF)
    assert model.read(F.R_IRQ_ENABLE) == 0x3F
    model.write(F.R_DESC_SIZE, 0x00AA0001)
    push(model, F.Desc(ncode=0, q=3, taps=2, m=1, t=9))
    assert model.read(F.R_DESC_ROOT) == 3
    assert model.read(F.R_DESC_WIN) == 2 | (1 << 8) | (9 << 16)


def test_status_fifo_while_held():
    model = fresh(0)
    model.hold_status(1)
    for tag in range(5):
        push(model)
        send(model, tag, 0)
        send(model, tag, 1)
    assert model.read(F.R_STATUS) >> 24 == 0x84
    assert (model.read(F.R_STATUS) >> 16) & 0xF == 0
    push(model)
    with pytest.raises(tlm.ScriptError):
        send(model, 5, 0)


def test_sink_hold_limit():
    model = fresh(0)
    model.hold_sink(1)
    for tag in range(3):
        push(model)
        send(model, tag, 0)
        send(model, tag, 1)
    push(model)
    with pytest.raises(tlm.ScriptError):
        send(model, 3, 0)


def test_reset_marks_streams_and_restarts_tags():
    model = fresh(2)
    send(model, 0, 0)
    send(model, 0, 1)
    send(model, 1, 0)
    model.reset()
    assert model.chn[-1] == "reset" and model.status[-1] == "reset"
    assert model.read(F.R_QUEUE) == 0 and model.read(F.R_SLOTS_DONE) == 0
    push(model)
    send(model, 0, 0)
    send(model, 0, 1)
    assert model.slots[-1].tag == 0 and not model.slots[-1].erased
