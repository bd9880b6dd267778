"""Transaction-level model of the estimator at its ports.

The model takes the pushes, pilot beats, register accesses and holds in the
order a testbench issues them, applies the ingress framing rules beat by beat
and produces the channel packets and status entries in slot order. Register
reads return the value once everything already sent has been processed.
"""

from dataclasses import dataclass, field

from . import fmt as F
from . import slot as S


class ScriptError(Exception):
    """The stimulus would stall the testbench (a packet that can never be taken)."""


# Pipeline depth behind a held sink or status reader: slots whose pilots can
# still be taken before the ingress stops (see the design specification).
SINK_HOLD_SLOTS = 3
STATUS_HOLD_SLOTS = 5


@dataclass
class SlotResult:
    tag: int
    desc: F.Desc
    erased: bool
    noise_var: int = 0
    sat: list = field(default_factory=lambda: [0] * F.NUSR)
    zeroed: int = 0
    beats: list = field(default_factory=list)
    detail: dict = None


class Estimator:
    def __init__(self, keep_detail=False):
        self.keep_detail = keep_detail
        self.chn = []
        self.status = []
        self.slots = []
        self.sink_held = False
        self.status_held = False
        self.reset()

    # Reset and registers

    def reset(self):
        if getattr(self, "chn", None):
            self.chn.append("reset")
            self.status.append("reset")
        self.staged = [0, 0, 0]
        self.irq_enable = 0
        self.sticky = 0
        self.queue = []
        self.next_tag = 0
        self.err_desc = 0
        self.err_pil = 0
        self.slots_done = 0
        self.est_sat = [0] * F.NUSR
        self.fifo = []
        self.expected_tag = 0
        self.expected_block = 0
        self.current = None
        self.current_erased = False
        self.block_a = None
        self.mode = "idle"
        self.collected = []
        self.since_sink_hold = 0
        self.since_status_hold = 0

    def _count(self, name, amount, index=None):
        if amount <= 0:
            return
        if index is None:
            old = getattr(self, name)
            new = min(F.COUNT_MAX, old + amount)
            setattr(self, name, new)
        else:
            old = self.est_sat[index]
            new = min(F.COUNT_MAX, old + amount)
            self.est_sat[index] = new
        if new == F.COUNT_MAX and old != F.COUNT_MAX:
            self.sticky |= 1 << F.IRQ_CNT_SAT

    def push(self, size, root, win):
        """DESC_PUSH after the staging writes. Returns the expected PSLVERR."""
        self.staged = [size, root, win]
        desc = F.Desc.from_words(size, root, win)
        if len(self.queue) >= F.QUEUE_DEPTH or not desc.valid():
            self._count("err_desc", 1)
            self.sticky |= 1 << F.IRQ_DESC_ERR
            return 1
        self.queue.append((self.next_tag, desc))
        self.next_tag = (self.next_tag + 1) % F.TAGS
        return 0

    def read(self, addr):
        if addr == F.R_ID:
            return F.ID_VALUE
        if addr in (F.R_DESC_SIZE, F.R_DESC_ROOT, F.R_DESC_WIN):
            return self.staged[(addr - F.R_DESC_SIZE) // 4]
        if addr == F.R_QUEUE:
            level = len(self.queue)
            return level | (self.next_tag << 4) | (int(level == F.QUEUE_DEPTH) << 16)
        if addr == F.R_STATUS:
            if not self.fifo:
                return 0
            nv, tag, erased = self.fifo[0]
            return nv | (tag << 16) | (erased << 20) | (len(self.fifo) << 24) | (1 << 31)
        if addr == F.R_IRQ_STATUS:
            return self.sticky | int(bool(self.fifo))
        if addr == F.R_IRQ_ENABLE:
            return self.irq_enable
        if addr == F.R_ERR_DESC:
            return self.err_desc
        if addr == F.R_ERR_PIL:
            return self.err_pil
        if addr == F.R_SLOTS_DONE:
            return self.slots_done
        if F.R_EST_SAT <= addr < F.R_EST_SAT + 4 * F.NUSR and addr % 4 == 0:
            return self.est_sat[(addr - F.R_EST_SAT) // 4]
        return 0

    def write(self, addr, value):
        """Register write. Returns the expected PSLVERR."""
        if addr in (F.R_DESC_SIZE, F.R_DESC_ROOT, F.R_DESC_WIN):
            self.staged[(addr - F.R_DESC_SIZE) // 4] = value
        elif addr == F.R_DESC_PUSH:
            return self.push(*self.staged)
        elif addr == F.R_IRQ_STATUS:
            self.sticky &= ~(value & 0x3E)
        elif addr == F.R_IRQ_ENABLE:
            self.irq_enable = value & 0x3F
        elif addr == F.R_ERR_DESC:
            self.err_desc = 0
        elif addr == F.R_ERR_PIL:
            self.err_pil = 0
        elif addr == F.R_SLOTS_DONE:
            self.slots_done = 0
        elif F.R_EST_SAT <= addr < F.R_EST_SAT + 4 * F.NUSR and addr % 4 == 0:
            self.est_sat[(addr - F.R_EST_SAT) // 4] = 0
        elif addr in (F.R_ID, F.R_QUEUE, F.R_STATUS, F.R_STATUS_POP):
            pass
        else:
            return 1
        return 0

    # Holds of the testbench's sink and status reader

    def hold_sink(self, held):
        self.sink_held = bool(held)
        self.since_sink_hold = 0

    def hold_status(self, held):
        # Everything sent before a hold is assumed drained, so the FIFO starts empty.
        self.status_held = bool(held)
        self.since_status_hold = 0
        self.fifo = []

    # Ingress framing

    def _irq_pil(self, amount):
        if amount:
            self._count("err_pil", amount)
            self.sticky |= 1 << F.IRQ_PIL_ERR

    def _queued(self, ahead):
        if ahead >= len(self.queue):
            raise ScriptError("packet waits for a descriptor that is not queued (tag {})".format(
                (self.expected_tag + ahead) % F.TAGS))

    def _take(self):
        self._queued(0)
        if self.sink_held and self.since_sink_hold >= SINK_HOLD_SLOTS:
            raise ScriptError("the held sink stops the ingress before this slot")
        if self.status_held and self.since_status_hold >= STATUS_HOLD_SLOTS:
            raise ScriptError("the held status reader stops the ingress before this slot")
        tag, desc = self.queue.pop(0)
        assert tag == self.expected_tag
        self.current = desc
        self.current_erased = False
        self.block_a = None

    def _end_slot(self, erased, block_b=None):
        desc = self.current
        tag = self.expected_tag
        if erased:
            res = SlotResult(tag=tag, desc=desc, erased=True, beats=[(tag, 1, 0)])
        else:
            ya = F.pilot_block(self.block_a, desc.n)
            yb = F.pilot_block(block_b, desc.n)
            out = S.estimate(desc, ya[0], ya[1], yb[0], yb[1])
            words = F.channel_beats(out["h_re"], out["h_im"])
            beats = [(tag, int(i == len(words) - 1), w) for i, w in enumerate(words)]
            active = [u for u in range(F.NUSR) if (desc.mask >> u) & 1]
            res = SlotResult(tag=tag, desc=desc, erased=False, noise_var=out["noise_var"], sat=out["sat"],
                             zeroed=int(out["zeroed"][:, active].sum()), beats=beats,
                             detail=out if self.keep_detail else None)
        self.slots.append(res)
        self.chn.extend(res.beats)
        entry = (res.noise_var, tag, int(erased))
        self.status.append(entry)
        if self.status_held and len(self.fifo) < F.STATUS_DEPTH:
            self.fifo.append(entry)
        for u in range(F.NUSR):
            if res.sat[u]:
                self._count("est_sat", res.sat[u], index=u)
                self.sticky |= 1 << F.IRQ_EST_SAT
        self._count("slots_done", 1)
        self.sticky |= 1 << F.IRQ_SLOT_DONE
        self.since_sink_hold += 1
        self.since_status_hold += 1
        self.expected_tag = (self.expected_tag + 1) % F.TAGS
        self.expected_block = 0
        self.current = None
        self.current_erased = False
        self.block_a = None

    def _first_beat(self, tuser):
        """Decide what the packet starting with this TUSER does. Returns the new mode."""
        tag = (tuser >> 4) & 0xF
        block = tuser & 0xF
        if block >= 2:
            if self.expected_block == 0:
                self._queued(0)
            self._irq_pil(1)
            return "discard"
        errors = 0
        distance = (tag - self.expected_tag) % F.TAGS
        if distance >= 8:
            if self.expected_block == 0:
                self._queued(0)
            self._irq_pil(1)
            return "discard"
        if distance > 0:
            self._queued(distance - (1 if self.expected_block == 1 else 0))
            errors += 1
            for _ in range(distance):
                if self.expected_block == 0:
                    self._take()
                self._end_slot(erased=True)
        if self.expected_block == 0:
            self._take()
            if block == 1:
                self._end_slot(erased=True)
                self._irq_pil(errors + 1)
                return "discard"
            self._irq_pil(errors)
            return "collect"
        if block == 0:
            self._irq_pil(errors + 1)
            return "discard"
        self._irq_pil(errors)
        if self.current_erased:
            self._end_slot(erased=True)
            return "discard"
        return "collect"

    def _block_done(self, good):
        if self.expected_block == 0:
            if good:
                self.block_a = list(self.collected)
            else:
                self.current_erased = True
                self._irq_pil(1)
            self.expected_block = 1
        else:
            if good:
                self._end_slot(erased=self.current_erased, block_b=list(self.collected))
            else:
                self._irq_pil(1)
                self._end_slot(erased=True)

    def beat(self, tuser, last, word):
        """One accepted pilot beat."""
        if self.mode == "idle":
            self.mode = self._first_beat(tuser)
            self.collected = []
        if self.mode == "discard":
            if last:
                self.mode = "idle"
            return
        self.collected.append(word)
        size = 8 * self.current.n
        if last:
            self._block_done(len(self.collected) == size)
            self.mode = "idle"
        elif len(self.collected) == size:
            self._block_done(False)
            self.mode = "discard"

    def packet(self, tuser, beats):
        for last, word in beats:
            self.beat(tuser, last, word)
