#!/usr/bin/env python3
"""Write the stimulus and expected results of one estimator-to-detector chain case."""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "ce_model"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from bzmodel import channel as DC  # noqa: E402
from bzmodel import tlm as DT  # noqa: E402
from cemodel import channel as EC  # noqa: E402
from cemodel import fmt as EF  # noqa: E402
from cemodel import tlm as ET  # noqa: E402

SLOT_DEFAULTS = dict(n=64, cp=None, q=1, l=8, m=2, t=0, mask=0xFF, snr_db=30.0, level=EC.LEVEL, spread_db=0.0,
                     paths=3, delay=None, mod=0, blocks=2, passes=1, damage=None, damage_beats=None, cycles=0)
NCODE = {64: 0, 128: 1, 256: 2}

# Detector interrupt bits, from its interface specification
DET_IRQ = dict(SLOT_DONE=0, DESC_ERR=1, ANT_ERR=2, CHAN_ERR=3, LLR_SAT=6, PIVOT=7, CNT_SAT=8)

ESTIMATOR_CHECKS = ["ERR_DESC", "ERR_PIL", "SLOTS_DONE"] + ["EST_SAT%d" % u for u in range(8)] + \
    ["QUEUE", "STATUS", "IRQ_STATUS"]
ESTIMATOR_ADDR = dict(ERR_DESC=EF.R_ERR_DESC, ERR_PIL=EF.R_ERR_PIL, SLOTS_DONE=EF.R_SLOTS_DONE, QUEUE=EF.R_QUEUE,
                      STATUS=EF.R_STATUS, IRQ_STATUS=EF.R_IRQ_STATUS,
                      **{"EST_SAT%d" % u: EF.R_EST_SAT + 4 * u for u in range(8)})


class CaseError(Exception):
    pass


class DataSlot(DC.Slot):
    """The detector's data blocks over the channel and noise level that the pilots saw."""

    def __init__(self, rng, pilots, mask, mods, nblk):
        self.n = pilots.desc.n
        self.mask = mask
        self.mods = list(mods)
        self.sigma2 = pilots.sigma2
        self.h_true = np.transpose(pilots.h_true, (2, 0, 1))
        self.blocks = [self._block(rng) for _ in range(nblk)]


def expand_slots(case):
    base = dict(SLOT_DEFAULTS)
    base.update(case.get("defaults", {}))
    slots = []
    for entry in case["slots"]:
        slot = dict(base)
        slot.update(entry)
        for _ in range(int(slot.pop("count", 1))):
            slots.append(dict(slot))
    for slot in slots:
        if slot["cp"] is None:
            slot["cp"] = slot["n"] // 8
        if isinstance(slot["mod"], int):
            slot["mod"] = [slot["mod"]] * 8
    return slots


def lanes_of(word):
    return [(word >> (32 * a)) & 0xFFFFFFFF for a in range(8)]


def lane_hex(lanes):
    return "".join("%08x" % int(w) for w in lanes[::-1])


class Chain:
    def __init__(self, case):
        self.case = case
        self.seed = int(case.get("seed", 1))
        self.slots = expand_slots(case)
        self.estimator = ET.Estimator()
        self.script = []
        self.pilots = []
        self.det_pushes = []
        self.ant = []
        self.noise_held = 0
        self.status_seen = 0

    # Channel, pilots and data of one slot, drawn from one generator
    def draw(self, i):
        slot = self.slots[i]
        rng = np.random.default_rng([self.seed, i])
        desc = EF.Desc(ncode=NCODE[slot["n"]], mask=slot["mask"], q=slot["q"], taps=slot["l"], m=slot["m"],
                       t=slot["t"])
        pilots = EC.Slot(rng, desc, snr_db=slot["snr_db"], spread_db=slot["spread_db"], paths=slot["paths"],
                         max_delay=slot["delay"], level=slot["level"])
        data = DataSlot(rng, pilots, slot["mask"], slot["mod"], slot["blocks"])
        slot["desc"], slot["pilots"], slot["data"] = desc, pilots, data

    def ce_push(self, i):
        desc = self.slots[i]["desc"]
        words = (desc.size_word(), desc.root_word(), desc.win_word())
        if self.estimator.push(*words):
            raise CaseError("the estimator refuses the descriptor of slot %d" % i)
        self.script.append("ce_push %08x %08x %08x" % words)

    def packet(self, i, block, words, count=None):
        slot = self.slots[i]
        count = len(words) if count is None else count
        words = list(words[:count])
        lasts = [0] * count
        lasts[-1] = 1
        tuser = ((i % 16) << 4) | block
        self.estimator.packet(tuser, list(zip(lasts, words)))
        self.pilots += ["%d %064x" % (last, word) for last, word in zip(lasts, words)]
        self.script.append("pkt %02x %d %d" % (tuser, count, slot["cycles"]))

    def send_pilots(self, i):
        slot = self.slots[i]
        pilots = slot["pilots"]
        block_a = EF.pilot_beats(pilots.ya_re, pilots.ya_im)
        block_b = EF.pilot_beats(pilots.yb_re, pilots.yb_im)
        damage = slot["damage"]
        if damage is None:
            self.packet(i, 0, block_a)
        elif damage == "short_a":
            self.packet(i, 0, block_a, slot["damage_beats"] or len(block_a) // 2)
        elif damage != "b_only":
            raise CaseError("unknown damage %s" % damage)
        self.packet(i, 1, block_b)

    # The detector gets the slot's noise estimate, or the last one pushed when
    # the estimator erased the slot.
    def status(self, i):
        entries = [e for e in self.estimator.status if e != "reset"]
        if len(entries) <= self.status_seen:
            raise CaseError("no status entry for slot %d" % i)
        noise_var, tag, erased = entries[self.status_seen]
        self.status_seen += 1
        if tag != i % 16:
            raise CaseError("status entry of tag %d where slot %d was expected" % (tag, i))
        if not erased:
            self.noise_held = noise_var
        elif self.noise_held == 0:
            raise CaseError("slot %d is erased before any noise estimate exists" % i)
        self.script.append("status")

    def det_push(self, i):
        slot = self.slots[i]
        desc = DT.Descriptor(NCODE[slot["n"]], slot["cp"], slot["passes"], slot["blocks"], slot["mask"], slot["mod"],
                             self.noise_held)
        words = desc.words()
        self.det_pushes.append(words)
        self.script.append("det_push %08x %08x %08x %04x" % tuple(words))
        for b, blk in enumerate(slot["data"].blocks):
            lanes = DT.encode_antenna(blk["y_re"], blk["y_im"])
            self.ant.append(DT.Stream(np.arange(len(lanes)) == len(lanes) - 1,
                                      np.full(len(lanes), ((i % 16) << 4) | b), lanes))

    def build(self):
        count = len(self.slots)
        for i in range(count):
            self.draw(i)

        # Slot i+1's pilots go out before the status of slot i is awaited, so
        # the estimator overlaps two slots. The detector's push for slot i
        # must come before the firmware waits for the status of slot i+2.
        self.ce_push(0)
        self.send_pilots(0)
        for i in range(count):
            if i + 1 < count:
                self.ce_push(i + 1)
                self.send_pilots(i + 1)
            self.status(i)
            self.det_push(i)
        self.script.append("drain")
        self.script.append("gap 32")

        # detector model on the estimator model's channel packets
        beats = self.estimator.chn
        if "reset" in beats:
            raise CaseError("chain cases have no reset")
        self.link = DT.Stream([last for _, last, _ in beats], [tag for tag, _, _ in beats],
                              np.array([lanes_of(word) for _, _, word in beats], dtype=np.uint32).reshape(-1, 8))
        self.ant_stream = DT.Stream.concat(self.ant)
        self.result = DT.run(self.det_pushes, self.link, self.ant_stream)
        if any(self.result.rejected):
            raise CaseError("the detector refuses a descriptor")
        self.consistency()
        self.final_checks()

    def consistency(self):
        """Slots the estimator erased are exactly the slots whose blocks the detector erases."""
        erased_ce = {r.tag for r in self.estimator.slots if r.erased}
        for b in self.result.blocks:
            if b["erased"] != (b["tag"] in erased_ce):
                raise CaseError("tag %d blk %d: detector erasure %d, estimator erasure %d" % (
                    b["tag"], b["blk"], b["erased"], b["tag"] in erased_ce))
        if self.result.counters["ERR_CHAN"] != len(erased_ce):
            raise CaseError("ERR_CHAN %d for %d erase packets" % (self.result.counters["ERR_CHAN"], len(erased_ce)))

    def final_checks(self):
        for name in ESTIMATOR_CHECKS:
            self.script.append("check ce %s %08x" % (name, self.estimator.read(ESTIMATOR_ADDR[name])))
        counters = self.result.counters
        irq = 0
        for name, value in counters.items():
            base = name.rstrip("0123456789")
            bit = dict(SLOTS_DONE="SLOT_DONE", ERR_DESC="DESC_ERR", ERR_ANT="ANT_ERR",
                       ERR_CHAN="CHAN_ERR").get(base, base)
            if value > 0:
                irq |= 1 << DET_IRQ[bit]
            if value == DT.CNT_MAX:
                irq |= 1 << DET_IRQ["CNT_SAT"]
            self.script.append("check det %s %08x" % (name, value))
        tag = len(self.det_pushes) % 16
        self.script.append("check det QUEUE %08x" % ((tag << 4) | (tag << 8)))
        self.script.append("check det IRQ_STATUS %08x" % irq)

    def cycle_limit(self, sink):
        total = 20000
        for slot in self.slots:
            n = slot["n"]
            total += 200 * n + 4000 + 64 * n
            total += slot["blocks"] * (10 * n + slot["passes"] * (8 * n + 260))
        total += len(self.pilots)
        return (3 if sink == "random" else 2) * total

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "script.txt"), "w") as f:
            f.write("\n".join(self.script) + "\n")
        with open(os.path.join(out, "pilots.txt"), "w") as f:
            f.write("\n".join(self.pilots) + "\n")
        with open(os.path.join(out, "chn.txt"), "w") as f:
            for tag, last, word in self.estimator.chn:
                f.write("%x %d %064x\n" % (tag, last, word))
        with open(os.path.join(out, "status.txt"), "w") as f:
            for noise_var, tag, erased in self.estimator.status:
                f.write("%04x %x %d\n" % (noise_var, tag, erased))
        with open(os.path.join(out, "ant.txt"), "w") as f:
            for last, user, lanes in zip(self.ant_stream.last.tolist(), self.ant_stream.user.tolist(),
                                         self.ant_stream.lanes.tolist()):
                f.write("%d %02x %s\n" % (last, user & 0xFF, lane_hex(lanes)))
        with open(os.path.join(out, "llr.txt"), "w") as f:
            for tid, tuser, last, data in self.result.llr:
                f.write("%x %03x %d %016x\n" % (tid, tuser, last, data))
        sink = self.case.get("sink_mode", "random")
        meta = dict(
            description=self.case.get("description", ""),
            seed=self.seed,
            sink_mode=sink,
            cycle_limit=self.cycle_limit(sink),
            slots=[dict(tag=i % 16, n=s["n"], l=s["l"], m=s["m"], t=s["t"], mask=s["mask"], mod=s["mod"],
                        blocks=s["blocks"], passes=s["passes"], damage=s["damage"]) for i, s in enumerate(self.slots)],
            noise_var=[r.noise_var for r in self.estimator.slots],
            erased_slots=[r.tag for r in self.estimator.slots if r.erased],
            channel_beats=len(self.estimator.chn),
            antenna_beats=len(self.ant_stream),
            llr_beats=len(self.result.llr),
            estimate_saturations=sum(sum(r.sat) for r in self.estimator.slots),
            detector_counters=self.result.counters,
        )
        with open(os.path.join(out, "meta.json"), "w") as f:
            json.dump(meta, f, indent=1)
            f.write("\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.case) as f:
        case = json.load(f)
    chain = Chain(case)
    chain.build()
    chain.write(args.out)
    erased = sum(1 for r in chain.estimator.slots if r.erased)
    print("%s: %d slots (%d erased), %d channel beats, %d antenna beats, %d LLR beats" % (
        args.case, len(chain.slots), erased, len(chain.estimator.chn), len(chain.ant_stream), len(chain.result.llr)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
