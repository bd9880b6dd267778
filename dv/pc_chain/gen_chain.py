#!/usr/bin/env python3
"""Write the stimulus and expected results of one estimator-to-precoder chain case."""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "ce_model"))
sys.path.insert(0, os.path.join(HERE, "..", "pc_model"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from cemodel import channel as EC  # noqa: E402
from cemodel import fmt as EF  # noqa: E402
from cemodel import tlm as ET  # noqa: E402
from pcmodel import channel as PC  # noqa: E402
from pcmodel import fmt as PF  # noqa: E402
from pcmodel import tlm as PT  # noqa: E402

SLOT_DEFAULTS = dict(n=64, q=1, l=8, m=2, t=0, mask=0xFF, snr_db=30.0, level=EC.LEVEL, spread_db=0.0, paths=3,
                     delay=None, blocks=2, qam=16, damage=None, damage_beats=None, cycles=0,
                     sym_cycles=0)
NCODE = {64: 0, 128: 1, 256: 2}

# Firmware rule: alpha (UQ22.2) = ALPHA_PER_NOISE * noise_var (UQ14.2)
ALPHA_PER_NOISE = 8

ESTIMATOR_CHECKS = dict(ERR_DESC=EF.R_ERR_DESC, ERR_PIL=EF.R_ERR_PIL, SLOTS_DONE=EF.R_SLOTS_DONE,
                        QUEUE=EF.R_QUEUE, STATUS=EF.R_STATUS, IRQ_STATUS=EF.R_IRQ_STATUS,
                        **{"EST_SAT%d" % u: EF.R_EST_SAT + 4 * u for u in range(8)})
PRECODER_CHECKS = dict(ERR_DESC=PF.R_ERR_DESC, ERR_CHN=PF.R_ERR_CHN, ERR_SYM=PF.R_ERR_SYM,
                       BLK_SKIP=PF.R_BLK_SKIP, STATUS_OVF=PF.R_STATUS_OVF, CLAMP=PF.R_CLAMP,
                       OUT_SAT=PF.R_OUT_SAT, BLOCKS_DONE=PF.R_BLOCKS_DONE, QUEUE=PF.R_QUEUE,
                       STATUS=PF.R_STATUS, STATUS_BETA=PF.R_STATUS_BETA, LIMIT_STATE=PF.R_LIMIT_STATE,
                       IRQ_STATUS=PF.R_IRQ_STATUS)


class CaseError(Exception):
    pass


def expand_slots(case):
    base = dict(SLOT_DEFAULTS)
    base.update(case.get("defaults", {}))
    slots = []
    for entry in case["slots"]:
        unknown = (set(base) | set(entry)) - set(SLOT_DEFAULTS) - {"count"}
        if unknown:
            raise CaseError("unknown slot fields %s" % sorted(unknown))
        slot = dict(base)
        slot.update(entry)
        for _ in range(int(slot.pop("count", 1))):
            slots.append(dict(slot))
    return slots


def framed(words):
    return [(int(i == len(words) - 1), word) for i, word in enumerate(words)]


class Chain:
    def __init__(self, case):
        self.case = case
        self.seed = int(case.get("seed", 1))
        self.slots = expand_slots(case)
        self.estimator = ET.Estimator()
        self.precoder = PT.Precoder()
        self.script = []
        self.pilots = []
        self.symbols = []
        self.link_taken = 0
        self.status_seen = 0
        self.alphas = []

    # The physical channel of a slot gives the pilots; the estimator's
    # output is the precoder's channel.
    def ce_desc(self, slot):
        return EF.Desc(ncode=NCODE[slot["n"]], mask=slot["mask"], q=slot["q"], taps=slot["l"], m=slot["m"],
                       t=slot["t"])

    def pc_desc(self, slot, alpha):
        return PF.Desc(ncode=NCODE[slot["n"]], blocks=slot["blocks"], mask=slot["mask"], alpha=alpha)

    def limits(self):
        spec = self.case.get("limits", dict(top=1024, spread_db=3.0))
        if isinstance(spec, list):
            values = [int(v) for v in spec]
        else:
            rng = np.random.default_rng([self.seed, 1 << 22])
            values = PC.limits_for(rng, spec.get("spread_db", 3.0), spec.get("top", 1024))
        for a, value in enumerate(values):
            addr = PF.R_LIMIT + 4 * a
            err = self.precoder.write(addr, value)
            self.script.append("pc_write %03x %08x %d" % (addr, value, err))
        self.precoder.write(PF.R_LIMIT_COMMIT, 1)
        self.script.append("pc_write %03x %08x 0" % (PF.R_LIMIT_COMMIT, 1))

    def ce_push(self, slot):
        desc = self.ce_desc(slot)
        words = (desc.size_word(), desc.root_word(), desc.win_word())
        if self.estimator.push(*words):
            raise CaseError("the estimator refuses a descriptor")
        self.script.append("ce_push %08x %08x %08x" % words)

    # The firmware's alpha for slot i from the estimator's status entry of
    # that slot. An erased slot gets alpha 0, which the precoder never uses.
    def ce_status(self, i):
        entries = [e for e in self.estimator.status if e != "reset"]
        if len(entries) <= self.status_seen:
            raise CaseError("no estimator status entry for slot %d" % i)
        noise_var, tag, erased = entries[self.status_seen]
        self.status_seen += 1
        if tag != i % 16:
            raise CaseError("estimator status entry of tag %d where slot %d was expected" % (tag, i))
        alpha = 0 if erased else ALPHA_PER_NOISE * noise_var
        if alpha >= 1 << PF.ALPHA_W:
            raise CaseError("alpha %d out of range" % alpha)
        self.alphas.append(alpha)
        self.script.append("ce_status")
        return alpha

    def pc_push(self, slot, alpha):
        desc = self.pc_desc(slot, alpha)
        size, alpha = desc.size_word(), desc.alpha_word()
        if self.precoder.push(size, alpha):
            raise CaseError("the precoder refuses a descriptor")
        self.script.append("pc_push %08x %08x" % (size, desc.alpha_word()))

    def pilot_packet(self, i, block, words, count):
        words = list(words[:count])
        tuser = ((i % 16) << 4) | block
        beats = framed(words)
        self.estimator.packet(tuser, beats)
        self.pilots += ["%d %064x" % (last, word) for last, word in beats]
        self.script.append("pil %02x %d %d" % (tuser, count, self.slots[i]["cycles"]))

    def send_pilots(self, i, pilots):
        slot = self.slots[i]
        block_a = EF.pilot_beats(pilots.ya_re, pilots.ya_im)
        block_b = EF.pilot_beats(pilots.yb_re, pilots.yb_im)
        damage = slot["damage"]
        if damage is None:
            self.pilot_packet(i, 0, block_a, len(block_a))
        elif damage == "short_a":
            self.pilot_packet(i, 0, block_a, slot["damage_beats"] or len(block_a) // 2)
        elif damage != "b_only":
            raise CaseError("unknown damage %s" % damage)
        self.pilot_packet(i, 1, block_b, len(block_b))

    # Channel packets the estimator has sent since the last call go to the
    # precoder model, one packet per TLAST.
    def forward_link(self):
        beats = self.estimator.chn[self.link_taken:]
        self.link_taken = len(self.estimator.chn)
        packet = []
        for tag, last, word in beats:
            packet.append((last, word))
            if last:
                self.precoder.chn(tag, packet)
                packet = []
        if packet:
            raise CaseError("the estimator model left a channel packet open")

    def send_blocks(self, i):
        slot = self.slots[i]
        n = slot["n"]
        for block in range(slot["blocks"]):
            rng = np.random.default_rng([self.seed, i, block])
            s_re, s_im = PC.qam(rng, (n, PF.NUSR), slot["qam"])
            beats = framed(PF.symbol_beats(s_re, s_im))
            tuser = ((i % 16) << 4) | block
            self.precoder.sym(tuser, beats)
            self.symbols += ["%d %064x" % (last, word) for last, word in beats]
            cycles = slot["sym_cycles"]
            if cycles == "line":
                cycles = (9 * n * 125 + 63) // 64
            self.script.append("sym %02x %d %d" % (tuser, n, cycles))

    def start_slot(self, i):
        slot = self.slots[i]
        rng = np.random.default_rng([self.seed, i])
        pilots = EC.Slot(rng, self.ce_desc(slot), snr_db=slot["snr_db"], spread_db=slot["spread_db"],
                         paths=slot["paths"], max_delay=slot["delay"], level=slot["level"])
        self.ce_push(slot)
        self.send_pilots(i, pilots)

    # Slot i+1's pilots go out before the firmware waits for the status of
    # slot i, so the estimator overlaps two slots. The precoder's push of
    # slot i comes before the firmware waits for the status of slot i+2.
    def build(self):
        self.limits()
        count = len(self.slots)
        self.start_slot(0)
        for i, slot in enumerate(self.slots):
            if i + 1 < count:
                self.start_slot(i + 1)
            alpha = self.ce_status(i)
            self.pc_push(slot, alpha)
            self.forward_link()
            self.send_blocks(i)
        self.script.append("drain")
        self.script.append("gap 32")
        if not self.precoder.idle():
            raise CaseError("packets that the precoder would never take are left at the end")
        for name, addr in ESTIMATOR_CHECKS.items():
            if name == "STATUS":
                continue
            self.script.append("check ce %03x %08x" % (addr, self.estimator.read(addr)))
        for name, addr in PRECODER_CHECKS.items():
            if name in ("STATUS", "STATUS_BETA"):
                continue
            value, err = self.precoder.read(addr)
            self.script.append("check pc %03x %08x" % (addr, value))

    def cycle_limit(self, sink):
        total = 20000
        for slot in self.slots:
            n = slot["n"]
            total += 200 * n + 4000 + 64 * n + 2000 + slot["blocks"] * 9 * n
            if slot["sym_cycles"] == "line":
                total += slot["blocks"] * (9 * n * 125 + 63) // 64
        total += len(self.pilots) + len(self.symbols)
        return (3 if sink == "random" else 2) * total

    def power_lines(self):
        lines = []
        for slot in self.precoder.slots:
            if slot.prep is None:
                continue
            fields = ["%x" % slot.tag, str(slot.desc.nlog), str(slot.prep.r)]
            fields += ["%04x" % limit for limit in slot.limits]
            fields += ["%014x" % acc for acc in slot.prep.acc]
            lines.append(" ".join(fields))
        return lines

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        files = dict(
            script=self.script,
            pilots=self.pilots,
            sym=self.symbols,
            link=["%x %d %064x" % line for line in self.estimator.chn],
            ce_status=["%04x %x %d" % line for line in self.estimator.status],
            ant=["%03x %d %064x" % line for line in self.precoder.ant],
            status=[line.line() for line in self.precoder.status],
            power=self.power_lines(),
        )
        for name, lines in files.items():
            with open(os.path.join(out, name + ".txt"), "w") as f:
                f.write("".join(line + "\n" for line in lines))
        sink = self.case.get("sink_mode", "random")
        meta = dict(
            description=self.case.get("description", ""),
            seed=self.seed,
            sink_mode=sink,
            cycle_limit=self.cycle_limit(sink),
            slots=len(self.slots),
            estimator_erased=[r.tag for r in self.estimator.slots if r.erased],
            precoder_erased=[s.tag for s in self.precoder.slots if s.erased],
            link_beats=len(self.estimator.chn),
            ant_beats=len(self.precoder.ant),
            status_entries=len(self.precoder.status),
            alpha=self.alphas,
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
    erased_ce = {r.tag for r in chain.estimator.slots if r.erased}
    erased_pc = {s.tag for s in chain.precoder.slots if s.erased}
    if erased_ce != erased_pc:
        raise CaseError("the estimator erases tags %s, the precoder %s" % (sorted(erased_ce), sorted(erased_pc)))
    chain.write(args.out)
    print("%s: %d slots (%d erased), %d channel beats, %d antenna beats" % (
        args.case, len(chain.slots), len(erased_ce), len(chain.estimator.chn), len(chain.precoder.ant)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
