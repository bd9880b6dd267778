#!/usr/bin/env python3
"""Write the stimulus and expected results of one estimator case."""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from cemodel import channel as C  # noqa: E402
from cemodel import fmt as F  # noqa: E402
from cemodel import tlm  # noqa: E402

SLOT_DEFAULTS = dict(n=64, mask=0xFF, q=1, l=8, m=2, t=0, snr_db=30.0, spread_db=0.0, user_db=None, paths=3,
                     delay=None, last_at_max=False, level=C.LEVEL, noise=True, cycles=0)
NCODE = {64: 0, 128: 1, 256: 2}
REGS = dict(ID=F.R_ID, DESC_SIZE=F.R_DESC_SIZE, DESC_ROOT=F.R_DESC_ROOT, DESC_WIN=F.R_DESC_WIN,
            QUEUE=F.R_QUEUE, STATUS=F.R_STATUS, IRQ_STATUS=F.R_IRQ_STATUS, IRQ_ENABLE=F.R_IRQ_ENABLE,
            ERR_DESC=F.R_ERR_DESC, ERR_PIL=F.R_ERR_PIL, SLOTS_DONE=F.R_SLOTS_DONE,
            **{"EST_SAT{}".format(u): F.R_EST_SAT + 4 * u for u in range(F.NUSR)})
FINAL_CHECKS = ["ERR_DESC", "ERR_PIL", "SLOTS_DONE"] + ["EST_SAT{}".format(u) for u in range(F.NUSR)] + \
    ["QUEUE", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "ID"]
SETTLE_CYCLES = 32


def random_slots(spec, seed):
    """Slot fields drawn on the case seed, every one of them legal."""
    rng = np.random.default_rng([seed, 1 << 21])
    slots = []
    for _ in range(spec["count"]):
        n = int(rng.choice(spec.get("sizes", [64, 128])))
        taps = int(rng.integers(1, 3 * n // 16 + 1))
        m_top = min(F.M_MAX, int(np.log2(n // 4 - taps)))
        slots.append(dict(n=n, l=taps, m=int(rng.integers(0, m_top + 1)), q=int(rng.integers(0, n)) * 2 + 1,
                          t=int(rng.choice([0, int(rng.integers(1, 256))])), mask=int(rng.integers(0, 256)),
                          snr_db=float(rng.uniform(0.0, 40.0)), spread_db=float(rng.uniform(0.0, 12.0)),
                          paths=int(rng.integers(1, 7)),
                          cycles=int(rng.choice([0, 8 * n + int(rng.integers(0, 600))]))))
    return slots


def expand_slots(case):
    base = dict(SLOT_DEFAULTS)
    base.update(case.get("defaults", {}))
    slots = []
    entries = list(case.get("slots", []))
    if "random" in case:
        entries += random_slots(case["random"], int(case.get("seed", 1)))
    for entry in entries:
        slot = dict(base)
        slot.update(entry)
        for _ in range(int(slot.pop("count", 1))):
            slots.append(dict(slot))
    return slots


def descriptor(slot, changes=None):
    fields = dict(ncode=NCODE[slot["n"]], mask=slot["mask"], q=slot["q"], taps=slot["l"], m=slot["m"],
                  t=slot["t"])
    for key, value in (changes or {}).items():
        if key == "n":
            fields["ncode"] = NCODE[value]
        else:
            fields[{"l": "taps"}.get(key, key)] = value
    return F.Desc(**fields)


def address(name):
    if isinstance(name, int):
        return name
    return REGS[name] if name in REGS else int(name, 16)


class Case:
    def __init__(self, case):
        self.case = case
        self.seed = int(case.get("seed", 1))
        self.slots = expand_slots(case)
        self.data = {}
        self.tags = {}
        self.model = tlm.Estimator()
        self.junk = np.random.default_rng([self.seed, 1 << 20])
        self.script = []
        self.pilots = []
        self.cycles = 20000

    # Data

    def slot_data(self, i):
        if i not in self.data:
            slot = self.slots[i]
            rng = np.random.default_rng([self.seed, i])
            self.data[i] = C.Slot(rng, descriptor(slot), snr_db=slot["snr_db"], spread_db=slot["spread_db"],
                                  user_db=slot["user_db"], paths=slot["paths"], max_delay=slot["delay"],
                                  last_at_max=slot["last_at_max"], level=slot["level"], noise=slot["noise"])
        return self.data[i]

    def block_words(self, i, block):
        data = self.slot_data(i)
        if block == 0:
            return F.pilot_beats(data.ya_re, data.ya_im)
        return F.pilot_beats(data.yb_re, data.yb_im)

    def junk_words(self, count):
        lanes = self.junk.integers(0, 1 << 32, (count, F.NLANE), dtype=np.uint64)
        return [sum(int(v) << (32 * a) for a, v in enumerate(row)) for row in lanes]

    # Steps

    def push(self, i, changes=None, must_pass=False):
        desc = descriptor(self.slots[i], changes)
        size, root, win = desc.size_word(), desc.root_word(), desc.win_word()
        tag = self.model.next_tag
        err = self.model.push(size, root, win)
        if must_pass and err:
            raise tlm.ScriptError("push of slot {} is refused".format(i))
        if not err:
            self.tags[i] = tag
            self.cycles += 200 * desc.n + 4000
        self.script.append("push {:08x} {:08x} {:08x} {}".format(size, root, win, err))

    def pkt(self, step):
        i = step["pkt"]
        n = self.slots[i]["n"]
        block = step.get("block", 0)
        if "tag" in step:
            tag = step["tag"] % F.TAGS
        else:
            source = step.get("tag_of", i)
            if source not in self.tags:
                raise tlm.ScriptError("slot {} has no tag".format(source))
            tag = (self.tags[source] + step.get("tag_add", 0)) % F.TAGS
        tuser = (tag << 4) | (step.get("blk", block) & 0xF)
        count = step.get("beats", 8 * n)
        words = self.junk_words(count) if step.get("junk") else self.block_words(i, block)[:count]
        if len(words) < count:
            words += self.junk_words(count - len(words))
        lasts = [0] * count
        if step.get("tlast", "end") == "end":
            lasts[-1] = 1
        cycles = step.get("cycles", self.slots[i]["cycles"])
        self.model.packet(tuser, list(zip(lasts, words)))
        for last, word in zip(lasts, words):
            self.pilots.append("{} {:064x}".format(last, word))
        self.script.append("pkt {:02x} {} {}".format(tuser, count, cycles))
        self.cycles += max(count, cycles) + 50

    def run(self, first, stop, ahead):
        for i in range(first, stop):
            for j in range(i, min(stop, i + ahead + 1)):
                if j not in self.tags:
                    self.push(j, must_pass=True)
            self.pkt(dict(pkt=i, block=0))
            self.pkt(dict(pkt=i, block=1))

    def check(self, name):
        addr = address(name)
        self.script.append("check {:03x} {:08x}".format(addr, self.model.read(addr)))

    def step(self, step):
        if "run" in step:
            first, stop = step["run"]
            self.run(first, stop, step.get("ahead", 1))
        elif "push" in step:
            self.push(step["push"], step.get("set"), step.get("must_pass", False))
        elif "pkt" in step:
            self.pkt(step)
        elif "gap" in step:
            self.script.append("gap {}".format(step["gap"]))
            self.cycles += step["gap"]
        elif "sink_hold" in step:
            self.model.hold_sink(step["sink_hold"])
            self.script.append("sink_hold {}".format(int(step["sink_hold"])))
        elif "status_hold" in step:
            self.model.hold_status(step["status_hold"])
            self.script.append("status_hold {}".format(int(step["status_hold"])))
        elif "reset" in step:
            self.model.reset()
            self.tags = {}
            self.script.append("reset")
        elif "drain" in step:
            self.script.append("drain")
            self.script.append("gap {}".format(SETTLE_CYCLES))
        elif "check" in step:
            names = step["check"] if isinstance(step["check"], list) else [step["check"]]
            for name in names:
                self.check(name)
        elif "checks" in step:
            for name in FINAL_CHECKS:
                self.check(name)
        elif "write" in step:
            addr, value = address(step["write"][0]), int(step["write"][1])
            self.model.write(addr, value)
            self.script.append("write {:03x} {:08x}".format(addr, value))
        else:
            raise ValueError("unknown step {}".format(step))

    def build(self):
        steps = self.case.get("steps")
        if steps is None:
            steps = [dict(run=[0, len(self.slots)], ahead=1), dict(drain=1), dict(checks=1)]
        for step in steps:
            self.step(step)

    # Output

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "script.txt"), "w") as f:
            f.write("\n".join(self.script) + "\n")
        with open(os.path.join(out, "pilots.txt"), "w") as f:
            f.write("\n".join(self.pilots) + "\n")
        with open(os.path.join(out, "chn.txt"), "w") as f:
            for line in self.model.chn:
                f.write("reset\n" if line == "reset" else "{:x} {} {:064x}\n".format(*line))
        with open(os.path.join(out, "status.txt"), "w") as f:
            for line in self.model.status:
                f.write("reset\n" if line == "reset" else "{:04x} {:x} {}\n".format(*line))
        with open(os.path.join(out, "meta.json"), "w") as f:
            json.dump(self.meta(), f, indent=1)
            f.write("\n")

    def meta(self):
        sink = self.case.get("sink_mode", "ready")
        factor = 3 if sink == "random" else 2
        results = self.model.slots
        return dict(
            description=self.case.get("description", ""),
            seed=self.seed,
            cycle_limit=int(factor * self.cycles),
            sink_mode=sink,
            slots=len(results),
            erased=sum(1 for r in results if r.erased),
            channel_beats=sum(1 for line in self.model.chn if line != "reset"),
            status_entries=sum(1 for line in self.model.status if line != "reset"),
            estimate_saturations=sum(sum(r.sat) for r in results),
            zeroed_taps=sum(r.zeroed for r in results),
            power_reset_edges=int(self.case.get("power_reset_edges", 0)),
        )


def generate(case, out=None, keep_detail=False):
    gen = Case(case)
    gen.model.keep_detail = keep_detail
    gen.build()
    if out:
        gen.write(out)
    return gen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.case) as f:
        case = json.load(f)
    generate(case, args.out)


if __name__ == "__main__":
    main()
