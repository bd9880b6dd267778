#!/usr/bin/env python3
"""Write the stimulus and expected results of one precoder case."""

import argparse
import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from pcmodel import arith as A  # noqa: E402
from pcmodel import channel as CH  # noqa: E402
from pcmodel import fmt as F  # noqa: E402
from pcmodel import tlm  # noqa: E402

SLOT_DEFAULTS = dict(n=64, blocks=4, mask=0xFF, alpha=None, snr_db=30.0, level=CH.LEVEL, spread_db=0.0, user_db=None,
                     near_singular=0.0, paths=4, qam=16, sym_level=CH.SYM_RMS, cycles=0, sym_cycles=0,
                     limits_close=None)
NCODE = {64: 0, 128: 1, 256: 2}
REGS = dict(ID=F.R_ID, DESC_SIZE=F.R_DESC_SIZE, DESC_ALPHA=F.R_DESC_ALPHA, DESC_PUSH=F.R_DESC_PUSH, QUEUE=F.R_QUEUE,
            STATUS=F.R_STATUS, STATUS_BETA=F.R_STATUS_BETA, STATUS_POP=F.R_STATUS_POP, IRQ_STATUS=F.R_IRQ_STATUS,
            IRQ_ENABLE=F.R_IRQ_ENABLE, ERR_DESC=F.R_ERR_DESC, ERR_CHN=F.R_ERR_CHN, ERR_SYM=F.R_ERR_SYM,
            BLK_SKIP=F.R_BLK_SKIP, STATUS_OVF=F.R_STATUS_OVF, CLAMP=F.R_CLAMP, OUT_SAT=F.R_OUT_SAT,
            BLOCKS_DONE=F.R_BLOCKS_DONE, LIMIT_COMMIT=F.R_LIMIT_COMMIT, LIMIT_STATE=F.R_LIMIT_STATE,
            **{"LIMIT{}".format(a): F.R_LIMIT + 4 * a for a in range(F.NANT)},
            **{"LIMIT_CUR{}".format(a): F.R_LIMIT_CUR + 4 * a for a in range(F.NANT)})
COUNTER_NAMES = ["ERR_DESC", "ERR_CHN", "ERR_SYM", "BLK_SKIP", "STATUS_OVF", "CLAMP", "OUT_SAT", "BLOCKS_DONE"]
FINAL_CHECKS = COUNTER_NAMES + ["QUEUE", "STATUS", "STATUS_BETA", "LIMIT_STATE", "IRQ_STATUS", "IRQ_ENABLE", "ID"]
# registers whose value depends on when status entries are pushed
STATUS_REGS = {F.R_STATUS, F.R_STATUS_BETA, F.R_STATUS_OVF, F.R_IRQ_STATUS, F.R_CLAMP}
SETTLE_CYCLES = 32
DEFAULT_LIMITS = dict(top=1024, spread_db=3.0)


def line_cycles(n):
    return int(math.ceil((n + n // 8) * 15.625))


def random_slots(spec, seed):
    """Slot fields drawn on the case seed, every one of them legal."""
    rng = np.random.default_rng([seed, 1 << 21])
    slots = []
    for _ in range(spec["count"]):
        n = int(rng.choice(spec.get("sizes", [64, 128])))
        slots.append(dict(n=n, blocks=int(rng.integers(1, spec.get("blocks_max", 4) + 1)),
                          mask=int(rng.choice([0xFF, int(rng.integers(1, 256))])),
                          snr_db=float(rng.choice([0.0, 10.0, 20.0, 30.0, float(rng.uniform(0, 40))])),
                          spread_db=float(rng.uniform(0.0, 20.0)), paths=int(rng.integers(1, 7)),
                          qam=int(rng.choice(CH.QAM_ORDERS)),
                          cycles=int(rng.choice([0, 64 * n + int(rng.integers(0, 600))]))))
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


def slot_alpha(slot):
    if slot["alpha"] is not None:
        return int(slot["alpha"])
    return CH.alpha_for(slot["snr_db"], slot["level"])


def descriptor(slot, changes=None):
    fields = dict(ncode=NCODE[slot["n"]], blocks=slot["blocks"], mask=slot["mask"], alpha=slot_alpha(slot))
    for key, value in (changes or {}).items():
        if key == "n":
            fields["ncode"] = NCODE[value]
        else:
            fields[key] = value
    return F.Desc(**fields)


def address(name):
    if isinstance(name, int):
        return name
    return REGS[name] if name in REGS else int(name, 16)


def limit_table(spec, seed):
    """A list of 64 codes, {"top": T, "spread_db": D} or {"all": P, "ramp": d, "a": {antenna: P}}."""
    if isinstance(spec, list):
        if len(spec) != F.NANT:
            raise ValueError("a limit table has 64 entries")
        return [int(v) for v in spec]
    if "all" in spec:
        table = [min(65535, max(1, int(spec["all"]) + int(spec.get("ramp", 0)) * a)) for a in range(F.NANT)]
        for a, value in spec.get("a", {}).items():
            table[int(a)] = int(value)
        return table
    rng = np.random.default_rng([seed, 1 << 22])
    return CH.limits_for(rng, spec.get("spread_db", 3.0), spec.get("top", 1024))


def close_limits(acc, first, second):
    """Limits with antenna first limiting and second one code of its limit away, the rest at 65535."""
    others = max([acc[x] for x in range(F.NANT) if x not in (first, second)] + [1])
    if acc[first] == 0 or acc[second] == 0:
        raise tlm.ScriptError("limits_close needs power on both antennas")
    p_first = max(1, min(1024, (65535 * acc[first]) // (2 * others)))
    # the smallest P[second] that still leaves first limiting
    p_second = (acc[second] * p_first) // acc[first] + 1
    if p_second > 65535:
        p_first = max(1, (65534 * acc[first]) // acc[second])
        p_second = (acc[second] * p_first) // acc[first] + 1
    table = [65535] * F.NANT
    table[first] = p_first
    table[second] = p_second
    return table


class Case:
    def __init__(self, case):
        self.case = case
        self.seed = int(case.get("seed", 1))
        self.slots = expand_slots(case)
        self.data = {}
        self.tags = {}
        self.model = tlm.Precoder()
        self.junk = np.random.default_rng([self.seed, 1 << 20])
        self.script = []
        self.chn_lines = []
        self.sym_lines = []
        self.cycles = 20000
        self.waited = 0
        self.closed = set()

    # Data

    def channel(self, i):
        if i not in self.data:
            slot = self.slots[i]
            rng = np.random.default_rng([self.seed, i])
            self.data[i] = CH.Channel(rng, slot["n"], spread_db=slot["spread_db"], user_db=slot["user_db"],
                                      paths=slot["paths"], level=slot["level"],
                                      near_singular=slot["near_singular"])
        return self.data[i]

    def symbols(self, i, block):
        slot = self.slots[i]
        rng = np.random.default_rng([self.seed, i, block])
        return CH.qam(rng, (slot["n"], F.NUSR), slot["qam"], slot["sym_level"])

    def junk_words(self, count):
        lanes = self.junk.integers(0, 1 << 32, (count, F.NLANE), dtype=np.uint64)
        return [sum(int(v) << (32 * a) for a, v in enumerate(row)) for row in lanes]

    def tag_for(self, step, i):
        if "tag" in step:
            return step["tag"] % F.TAGS
        source = step.get("tag_of", i)
        if source not in self.tags:
            raise tlm.ScriptError("slot {} has no tag".format(source))
        return (self.tags[source] + step.get("tag_add", 0)) % F.TAGS

    @staticmethod
    def framed(words, count, tlast):
        lasts = [0] * count
        if tlast == "end" and count:
            lasts[-1] = 1
        return list(zip(lasts, words))

    # Steps

    def push(self, i, changes=None, must_pass=False):
        desc = descriptor(self.slots[i], changes)
        size, alpha = desc.size_word(), desc.alpha_word()
        tag = self.model.next_tag
        err = self.model.push(size, alpha)
        if must_pass and err:
            raise tlm.ScriptError("push of slot {} is refused".format(i))
        if not err:
            self.tags[i] = tag
            self.cycles += 64 * desc.n + 2000 + desc.blocks * (line_cycles(desc.n) + 9 * desc.n)
        self.script.append("push {:08x} {:08x} {}".format(size, alpha, err))

    def chn(self, step):
        i = step["chn"]
        n = self.slots[i]["n"]
        if self.slots[i]["limits_close"] and i not in self.closed:
            self.closed.add(i)
            first, second = self.slots[i]["limits_close"]
            data = self.channel(i)
            probe = A.Slot(descriptor(self.slots[i]), data.h_re, data.h_im, [1] * F.NANT)
            self.write_limits(close_limits(probe.acc, int(first), int(second)))
            self.commit(dict(commit=1))
        tag = self.tag_for(step, i)
        count = step.get("beats", 64 * n)
        if step.get("junk"):
            words = self.junk_words(count)
        else:
            data = self.channel(i)
            words = F.channel_beats(data.h_re, data.h_im)[:count]
            if len(words) < count:
                words += self.junk_words(count - len(words))
        beats = self.framed(words, count, step.get("tlast", "end"))
        cycles = step.get("cycles", self.slots[i]["cycles"])
        self.model.chn(tag, beats)
        self.chn_lines += ["{} {:064x}".format(last, word) for last, word in beats]
        self.script.append("chn {:x} {} {}".format(tag, count, cycles))
        self.cycles += max(count, cycles) + 50

    def blk(self, step):
        i = step["blk"]
        block = step.get("block", 0)
        slot = self.slots[i]
        n = slot["n"]
        tag = self.tag_for(step, i)
        tuser = (tag << 4) | (step.get("index", block) & 0xF)
        count = step.get("beats", n)
        if step.get("junk"):
            words = self.junk_words(count)
        else:
            s_re, s_im = self.symbols(i, block)
            words = F.symbol_beats(s_re, s_im)[:count]
            if len(words) < count:
                words += self.junk_words(count - len(words))
        beats = self.framed(words, count, step.get("tlast", "end"))
        cycles = step.get("cycles", slot["sym_cycles"])
        if cycles == "line":
            cycles = line_cycles(n)
        self.model.sym(tuser, beats)
        self.sym_lines += ["{} {:064x}".format(last, word) for last, word in beats]
        self.script.append("sym {:02x} {} {}".format(tuser, count, cycles))
        self.cycles += max(count, cycles, 8 * count) + 50

    def blocks(self, i):
        for block in range(self.slots[i]["blocks"]):
            self.blk(dict(blk=i, block=block))

    def run(self, first, stop, ahead):
        for i in range(first, stop):
            for j in range(i, min(stop, i + ahead + 1)):
                if j not in self.tags:
                    self.push(j, must_pass=True)
            self.chn(dict(chn=i))
            self.blocks(i)

    def wait_status(self):
        if self.waited != self.model.pushed:
            self.script.append("wait status {}".format(self.model.pushed))
            self.waited = self.model.pushed

    def write_limits(self, values, first=0):
        for a, value in enumerate(values, start=first):
            addr = F.R_LIMIT + 4 * a
            err = self.model.write(addr, value)
            self.script.append("write {:03x} {:08x} {}".format(addr, value, err))

    def commit(self, step):
        if "sync" in step:
            tag = self.tags.get(step["sync"])
            if tag is None:
                raise tlm.ScriptError("commit_sync to slot {} before its push".format(step["sync"]))
            offset = int(step.get("offset", 0))
            self.model.commit_sync(tag, before=offset < 0)
            self.script.append("commit_sync {:x} {}".format(tag, offset))
            return
        self.wait_status()
        self.model.write(F.R_LIMIT_COMMIT, 1)
        self.script.append("write {:03x} {:08x} 0".format(F.R_LIMIT_COMMIT, 1))

    def check(self, name):
        addr = address(name)
        if addr in STATUS_REGS:
            self.wait_status()
        value, err = self.model.read(addr)
        if err:
            raise tlm.ScriptError("check of an unlisted address {:03x}".format(addr))
        self.script.append("check {:03x} {:08x}".format(addr, value))

    def step(self, step):
        if "run" in step:
            first, stop = step["run"]
            self.run(first, stop, step.get("ahead", 1))
        elif "push" in step:
            before = len(self.script)
            self.push(step["push"], step.get("set"), step.get("must_pass", False))
            if "expect_error" in step and int(self.script[before].split()[-1]) != int(step["expect_error"]):
                raise tlm.ScriptError("push of slot {} does not give PSLVERR {}".format(step["push"],
                                                                                       step["expect_error"]))
        elif "chn" in step:
            self.chn(step)
        elif "blk" in step:
            self.blk(step)
        elif "blocks" in step:
            self.blocks(step["blocks"])
        elif "limit" in step:
            a, value = step["limit"]
            self.write_limits([int(value)], first=int(a))
        elif "limits" in step:
            self.write_limits([int(v) for v in step["limits"]])
        elif "commit" in step:
            self.commit(step)
        elif "wait" in step:
            if step["wait"] not in ("chn", "sym"):
                raise ValueError("unknown wait {}".format(step["wait"]))
            self.script.append("wait {}".format(step["wait"]))
        elif "wait_status" in step:
            self.wait_status()
        elif "wait_blocks" in step:
            count = step["wait_blocks"]
            done = self.model.counters_since_reset["packets"]
            count = done if count == "all" else int(count)
            if count > done:
                raise tlm.ScriptError("wait_blocks {} would never end ({} packets)".format(count, done))
            self.script.append("wait blocks {}".format(count))
        elif "pop" in step:
            if not self.model.status_held:
                raise tlm.ScriptError("pop without status_hold races the status reader")
            self.wait_status()
            if not self.model.fifo:
                raise tlm.ScriptError("pop on an empty status FIFO")
            self.model.pop()
            self.script.append("pop")
        elif "gap" in step:
            self.script.append("gap {}".format(step["gap"]))
            self.cycles += step["gap"]
        elif "sink_hold" in step:
            self.script.append("sink_hold {}".format(int(step["sink_hold"])))
        elif "status_hold" in step:
            self.model.hold_status(step["status_hold"])
            self.script.append("status_hold {}".format(int(step["status_hold"])))
        elif "reset" in step:
            self.model.reset()
            self.tags = {}
            self.waited = 0
            self.script.append("reset")
        elif "drain" in step:
            self.script.append("drain {} {}".format(self.model.counters_since_reset["beats"],
                                                   self.model.pushed - self.model.dropped))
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
            err = self.model.write(addr, value)
            self.script.append("write {:03x} {:08x} {}".format(addr, value, err))
        else:
            raise ValueError("unknown step {}".format(step))

    def build(self):
        limits = self.case.get("limits", DEFAULT_LIMITS)
        if limits is not None:
            self.write_limits(limit_table(limits, self.seed))
            self.model.write(F.R_LIMIT_COMMIT, 1)
            self.script.append("write {:03x} {:08x} 0".format(F.R_LIMIT_COMMIT, 1))
        steps = self.case.get("steps")
        if steps is None:
            steps = [dict(run=[0, len(self.slots)], ahead=1), dict(drain=1), dict(checks=1)]
        for step in steps:
            self.step(step)
        if not self.model.idle():
            raise tlm.ScriptError("packets that the block would never take are left at the end")

    # Output

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "script.txt"), "w") as f:
            f.write("\n".join(self.script) + "\n")
        for name, lines in (("chn", self.chn_lines), ("sym", self.sym_lines)):
            with open(os.path.join(out, name + ".txt"), "w") as f:
                f.write("".join(line + "\n" for line in lines))
        with open(os.path.join(out, "ant.txt"), "w") as f:
            for line in self.model.ant:
                f.write("reset\n" if line == "reset" else "{:03x} {} {:064x}\n".format(*line))
        with open(os.path.join(out, "status.txt"), "w") as f:
            for line in self.model.status:
                f.write("reset\n" if line == "reset" else line.line() + "\n")
        with open(os.path.join(out, "power.txt"), "w") as f:
            for line in self.model.power:
                f.write(line + "\n")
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
            blocks=sum(r.sent for r in results),
            ant_beats=sum(1 for line in self.model.ant if line != "reset"),
            status_entries=sum(1 for line in self.model.status if line != "reset"),
            dropped=self.model.dropped_total,
            clamps=sum(r.clamps for r in results),
            out_sat=sum(r.out_sat for r in results),
            step_downs=sum(r.prep.beta["steps"] for r in results if r.prep is not None),
            counters={name: self.model.counters[F.COUNTERS[REGS[name]]] for name in COUNTER_NAMES},
            power_reset_edges=int(self.case.get("power_reset_edges", 0)),
        )


def generate(case, out=None):
    gen = Case(case)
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
