"""Transaction-level model of the precoder at its ports.

The model takes pushes, register accesses, channel packets and symbol
packets in the order a testbench queues them. A packet that the block would
hold (a channel packet whose descriptor is not queued yet, a symbol packet
whose slot the loader has not taken) waits in the model too and is handled
as soon as the push or packet that frees it arrives. A slot's status entry is
pushed when its channel packet has been handled.
"""

from dataclasses import dataclass, field

import numpy as np

from . import arith as A
from . import fmt as F


class ScriptError(Exception):
    """The stimulus cannot be run as written (the testbench would stall)."""


@dataclass
class SlotState:
    tag: int
    desc: F.Desc
    erased: bool
    prep: object = None
    limits: list = None
    next_block: int = 0
    sent: int = 0
    ended: bool = False
    clamps: int = 0
    out_sat: int = 0
    blocks: list = field(default_factory=list)


@dataclass
class Status:
    ant: int
    tag: int
    erased: int
    bm: int
    be: int

    def line(self):
        return "{:02x} {:x} {} {:04x} {:02x}".format(self.ant, self.tag, self.erased, self.bm, self.be & 0xFF)


class Precoder:
    def __init__(self, keep_detail=False):
        self.keep_detail = keep_detail
        self.ant = []
        self.status = []
        self.power = []
        self.dropped_total = 0
        self.slots = []
        self.started = False
        self.reset()

    # Reset and registers

    def reset(self):
        if self.started:
            self.ant.append("reset")
            self.status.append("reset")
            self.power.append("reset")
        self.started = True
        self.staged = [0, 0]
        self.irq_enable = 0
        self.sticky = 0
        self.queue = []
        self.next_tag = 0
        self.counters = {name: 0 for name in F.COUNTERS.values()}
        self.pending = [F.LIMIT_RESET] * F.NANT
        self.committed = [F.LIMIT_RESET] * F.NANT
        self.armed = None
        self.fifo = []
        self.status_held = False
        self.pushed = 0
        self.dropped = 0
        self.counters_since_reset = dict(packets=0, beats=0)
        self.chn_expected = 0
        self.chn_beats = []
        self.sym_beats = []
        self.chn_mode = "idle"
        self.chn_ahead = False
        self.sym_mode = "idle"
        self.chn_words = []
        self.sym_words = []
        self.chn_slot = None
        self.sym_slot = None
        self.sym_index = 0
        self.live = []

    def count(self, name, amount=1):
        if amount <= 0:
            return
        old = self.counters[name]
        new = min(F.COUNT_MAX, old + amount)
        self.counters[name] = new
        bit = F.COUNTER_IRQ[name]
        if bit is not None:
            self.sticky |= 1 << bit
        if new == F.COUNT_MAX and old != F.COUNT_MAX:
            self.sticky |= 1 << F.IRQ_CNT_SAT

    def push(self, size, alpha):
        """DESC_PUSH after the staging writes. Returns the expected PSLVERR."""
        self.staged = [size & 0x00FF0F03, alpha & 0xFFFFFF]
        desc = F.Desc.from_words(size, alpha)
        if len(self.queue) >= F.QUEUE_DEPTH or not desc.valid():
            self.count("err_desc")
            return 1
        self.queue.append((self.next_tag, desc))
        self.next_tag = (self.next_tag + 1) % F.TAGS
        self.progress()
        return 0

    def read(self, addr):
        """Register value once everything queued has been handled, and the expected PSLVERR."""
        if addr == F.R_ID:
            return F.ID_VALUE, 0
        if addr == F.R_DESC_SIZE:
            return self.staged[0], 0
        if addr == F.R_DESC_ALPHA:
            return self.staged[1], 0
        if addr in (F.R_DESC_PUSH, F.R_STATUS_POP, F.R_LIMIT_COMMIT):
            return 0, 0
        if addr == F.R_QUEUE:
            level = len(self.queue)
            return level | (self.next_tag << 4) | (int(level == F.QUEUE_DEPTH) << 16), 0
        if addr == F.R_STATUS:
            if not self.fifo:
                return 0, 0
            e = self.fifo[0]
            return e.ant | (e.tag << 8) | (e.erased << 12) | (len(self.fifo) << 16) | (1 << 31), 0
        if addr == F.R_STATUS_BETA:
            if not self.fifo or self.fifo[0].erased:
                return 0, 0
            return self.fifo[0].bm | ((self.fifo[0].be & 0xFF) << 16), 0
        if addr == F.R_IRQ_STATUS:
            return self.sticky | int(bool(self.fifo)), 0
        if addr == F.R_IRQ_ENABLE:
            return self.irq_enable, 0
        if addr in F.COUNTERS:
            return self.counters[F.COUNTERS[addr]], 0
        if addr == F.R_LIMIT_STATE:
            return 0, 0
        if F.R_LIMIT <= addr < F.R_LIMIT + 4 * F.NANT and addr % 4 == 0:
            return self.pending[(addr - F.R_LIMIT) // 4], 0
        if F.R_LIMIT_CUR <= addr < F.R_LIMIT_CUR + 4 * F.NANT and addr % 4 == 0:
            return self.committed[(addr - F.R_LIMIT_CUR) // 4], 0
        return 0, 1

    def irq(self):
        """Level of the irq output once settled."""
        return int(bool(self.read(F.R_IRQ_STATUS)[0] & self.irq_enable))

    def write(self, addr, value):
        """Register write. Returns the expected PSLVERR."""
        if addr == F.R_DESC_SIZE:
            self.staged[0] = value & 0x00FF0F03
        elif addr == F.R_DESC_ALPHA:
            self.staged[1] = value & 0xFFFFFF
        elif addr == F.R_DESC_PUSH:
            return self.push(*self.staged)
        elif addr == F.R_STATUS_POP:
            self.pop()
        elif addr == F.R_IRQ_STATUS:
            self.sticky &= ~(value & F.IRQ_STICKY)
        elif addr == F.R_IRQ_ENABLE:
            self.irq_enable = value & 0xFF
        elif addr in F.COUNTERS:
            self.counters[F.COUNTERS[addr]] = 0
        elif addr == F.R_LIMIT_COMMIT:
            self.committed = list(self.pending)
        elif F.R_LIMIT <= addr < F.R_LIMIT + 4 * F.NANT and addr % 4 == 0:
            if value & 0xFFFF == 0:
                self.count("err_desc")
                return 1
            self.pending[(addr - F.R_LIMIT) // 4] = value & 0xFFFF
        elif addr in (F.R_ID, F.R_QUEUE, F.R_STATUS, F.R_STATUS_BETA, F.R_LIMIT_STATE):
            pass
        elif F.R_LIMIT_CUR <= addr < F.R_LIMIT_CUR + 4 * F.NANT and addr % 4 == 0:
            pass
        else:
            return 1
        return 0

    def commit_sync(self, tag, before=False):
        """A commit timed against the beta step of the slot with this tag.

        In the cycle before the step starts (before) the step takes the new
        table. From its first cycle on, the commit is held, the step keeps
        the old table and the copy is made at its end.
        """
        if self.armed is not None:
            raise ScriptError("a synchronized commit is already armed")
        if any(s.tag == tag for s in self.live) or self.chn_slot is not None and self.chn_slot.tag == tag:
            raise ScriptError("commit_sync after the channel of slot tag {}".format(tag))
        self.armed = (tag, before)

    # Status FIFO

    def hold_status(self, held):
        # Everything pushed before a hold has been read, so the FIFO starts empty.
        self.status_held = bool(held)
        self.fifo = []

    def pop(self):
        if self.fifo:
            return self.fifo.pop(0)
        return None

    def push_status(self, entry):
        self.pushed += 1
        if not self.status_held:
            self.status.append(entry)
            return
        if len(self.fifo) >= F.STATUS_DEPTH:
            self.dropped += 1
            self.dropped_total += 1
            self.count("status_ovf")
            return
        self.fifo.append(entry)
        self.status.append(entry)

    # Streams, beat by beat

    def chn(self, tag, beats):
        """A channel packet as (TLAST, word) pairs, TUSER tag."""
        self.chn_beats.extend((tag & 0xF, last, word) for last, word in beats)
        self.progress()

    def sym(self, tuser, beats):
        """A symbol packet as (TLAST, word) pairs, TUSER {tag, block}."""
        self.sym_beats.extend((tuser & 0xFF, last, word) for last, word in beats)
        self.progress()

    def progress(self):
        moved = True
        while moved:
            moved = self._chn_step() | self._sym_step()

    def _take(self, erased):
        tag, desc = self.queue.pop(0)
        assert tag == self.chn_expected
        slot = SlotState(tag=tag, desc=desc, erased=erased)
        self.slots.append(slot)
        self.live.append(slot)
        self.chn_expected = (tag + 1) % F.TAGS
        return slot

    def _erase_taken(self, slot):
        slot.erased = True
        self.push_status(Status(0, slot.tag, 1, 0, 0))

    def _chn_first(self, tag):
        """Decide a channel packet at its first beat; None while it must wait."""
        distance = (tag - self.chn_expected) % F.TAGS
        if distance >= 8:
            self.count("err_chn")
            return "discard"
        if distance and not self.chn_ahead:
            self.count("err_chn")
            self.chn_ahead = True

        # A packet ahead erases the queued slots in front of it at once, so
        # the queue frees, and erases the rest as their descriptors arrive.
        while distance and self.queue:
            self._erase_taken(self._take(erased=True))
            distance -= 1
        if distance or not self.queue:
            return None
        self.chn_ahead = False
        self.chn_slot = self._take(erased=False)
        return "collect"

    def _chn_step(self):
        """Handle queued channel beats. Returns True when any moved."""
        moved = False
        while self.chn_beats:
            tag, last, word = self.chn_beats[0]
            if self.chn_mode == "idle":
                mode = self._chn_first(tag)
                if mode is None:
                    return moved
                self.chn_mode = mode
                self.chn_words = []
            self.chn_beats.pop(0)
            moved = True
            if self.chn_mode == "discard":
                if last:
                    self.chn_mode = "idle"
                continue
            self.chn_words.append(word)
            size = 64 * self.chn_slot.desc.n
            if last:
                self._chn_done(len(self.chn_words) == size)
                self.chn_mode = "idle"
            elif len(self.chn_words) == size:
                self._chn_done(False)
                self.chn_mode = "discard"
        return moved

    def _chn_done(self, good):
        slot = self.chn_slot
        self.chn_slot = None
        if not good:
            self.count("err_chn")
            self._erase_taken(slot)
            return
        h_re, h_im = F.channel_of(self.chn_words, slot.desc.n)
        armed = self.armed is not None and self.armed[0] == slot.tag
        if armed and self.armed[1]:
            self.committed = list(self.pending)
        slot.limits = list(self.committed)
        slot.prep = A.Slot(slot.desc, h_re, h_im, slot.limits)
        slot.clamps = slot.prep.clamps
        self.count("clamp", slot.clamps)
        beta = slot.prep.beta
        self.power.append("{:x} {} {} {} {}".format(
            slot.tag, slot.desc.nlog, slot.prep.r, " ".join("{:04x}".format(p) for p in slot.limits),
            " ".join("{:014x}".format(a) for a in slot.prep.acc)))
        self.push_status(Status(beta["c"], slot.tag, 0, beta["bm"], beta["be"]))
        if armed:
            self.committed = list(self.pending)
            self.armed = None

    def _oldest(self):
        for slot in self.live:
            if not slot.ended:
                return slot
        return None

    def _expected_tag(self):
        slot = self._oldest()
        if slot is not None:
            return slot.tag
        return self.chn_expected

    def _end(self, slot):
        if slot.next_block < slot.desc.blocks:
            self.count("blk_skip", slot.desc.blocks - slot.next_block)
        slot.ended = True
        self.live.remove(slot)

    def _sym_first(self, tuser):
        """Decide a symbol packet at its first beat; None while it must wait."""
        tag = tuser >> 4
        index = tuser & 0xF
        distance = (tag - self._expected_tag()) % F.TAGS
        if distance >= 8:
            self.count("err_sym")
            return "discard"
        # the packet waits until the loader has taken every slot up to its own
        pending = [s for s in self.live if not s.ended]
        if len(pending) < distance + 1:
            return None
        errors = 0
        if distance:
            errors += 1
            for slot in pending[:distance]:
                self._end(slot)
        slot = pending[distance]
        if index < slot.next_block or index >= slot.desc.blocks:
            self.count("err_sym", errors + 1)
            return "discard"
        if index > slot.next_block:
            self.count("blk_skip", index - slot.next_block)
            errors += 1
        self.count("err_sym", errors)
        self.sym_slot = slot
        self.sym_index = index
        return "collect"

    def _sym_step(self):
        moved = False
        while self.sym_beats:
            tuser, last, word = self.sym_beats[0]
            if self.sym_mode == "idle":
                mode = self._sym_first(tuser)
                if mode is None:
                    return moved
                self.sym_mode = mode
                self.sym_words = []
            self.sym_beats.pop(0)
            moved = True
            if self.sym_mode == "discard":
                if last:
                    self.sym_mode = "idle"
                continue
            self.sym_words.append(word)
            n = self.sym_slot.desc.n
            if last:
                self._sym_done(len(self.sym_words) == n)
                self.sym_mode = "idle"
            elif len(self.sym_words) == n:
                self._sym_done(False)
                self.sym_mode = "discard"
        return moved

    def _sym_done(self, good):
        slot = self.sym_slot
        index = self.sym_index
        self.sym_slot = None
        if not good:
            self.count("err_sym")
        self._send(slot, index, self.sym_words, not good)
        slot.next_block = index + 1
        if slot.next_block >= slot.desc.blocks:
            self._end(slot)

    def _send(self, slot, index, words, wrong):
        n = slot.desc.n
        tuser_base = (slot.tag << 4) | index
        if slot.erased:
            out = [0] * (8 * n)
            tusers = [tuser_base | 0x100] * (8 * n)
        else:
            s_re = np.zeros((n, F.NUSR), dtype=np.int64)
            s_im = np.zeros((n, F.NUSR), dtype=np.int64)
            if words:
                re, im = F.symbols_of(words)
                s_re[:len(words)] = re
                s_im[:len(words)] = im
            x_re, x_im, saturated = slot.prep.block(s_re, s_im)
            slot.out_sat += saturated
            self.count("out_sat", saturated)
            out = F.antenna_beats(x_re, x_im)
            tusers = [tuser_base] * (8 * n)
            if wrong:
                tusers[-1] |= 0x100
        for i, (tu, word) in enumerate(zip(tusers, out)):
            self.ant.append((tu, int(i == len(out) - 1), word))
        self.counters_since_reset["packets"] += 1
        self.counters_since_reset["beats"] += len(out)
        slot.sent += 1
        slot.blocks.append(index)
        self.count("blocks_done")

    def idle(self):
        """True when every queued beat has been handled and no frame is open."""
        return not self.chn_beats and not self.sym_beats and self.chn_mode == "idle" and self.sym_mode == "idle"
