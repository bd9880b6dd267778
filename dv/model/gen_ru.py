#!/usr/bin/env python3
"""Write the stimulus and expected results of one distributed-build case."""

import argparse
import json
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen  # noqa: E402
from bzmodel import channel as C  # noqa: E402
from bzmodel import ru  # noqa: E402
from bzmodel import tlm  # noqa: E402

RU_DEFAULTS = dict(late_timeout=600, skew=[0, 0, 0, 0], jitter=0, gap_pct=10, gain_db=[0, 0, 0, 0],
                   exp_extra=[0, 0, 0, 0], exp_extra_random=0, value_shift=[0, 0, 0, 0], line_rate=False)

# Cycles a unit waits, after the frame that a fault made late, before its next
# frame. It lets the stalled unit's next header reach the combiner first.
GATE_GUARD = 40

# Cycles added to a progress bound measured at the ports. A header reaches the
# head of an empty skew FIFO a few cycles after it is accepted, and irq follows
# RU_LATE's interrupt bit one cycle later. The interface gives only the latter.
PORT_SLACK = 6

# The next frame in queue order is awaited within this many cycles of the end
# or erasure of the frame before it.
AWAIT_CYCLES = 8


def draw_slot(rng, slot, gain_db):
    """Channel and blocks of one slot, with each radio unit's antennas at its own gain."""
    data = C.Slot(rng, slot["n"], slot["mask"], slot["mod"], 0, snr_db=slot["snr_db"],
                  spread_db=slot["spread_db"], user_db=slot["user_db"], taps=slot["taps"], cp=slot["cp"],
                  noise_var=slot["noise_var"], clone=slot["clone"])
    gain = np.repeat(10 ** (np.asarray(gain_db, dtype=float) / 20), ru.ANT_PER_RU)
    data.h_true = data.h_true * gain[None, :, None]
    data.h_re, data.h_im = C.quantize(data.h_true, C.H_LIMIT)
    if slot.get("inactive_full"):
        for u in range(8):
            if not (slot["mask"] >> u) & 1:
                data.h_re[:, :, u] = C.H_LIMIT
                data.h_im[:, :, u] = -C.H_LIMIT - 1
    data.blocks = [data._block(rng) for _ in range(slot["blocks"])]
    return data


class UnitFrame:
    def __init__(self, key, words, exponent):
        self.key = key
        self.words = list(words)
        self.last = [False] * (len(words) - 1) + [True]
        self.exponent = exponent
        self.delay = 0
        self.stall_after = -1
        self.stall_cycles = 0
        self.gate = None
        self.late = False
        self.dribble = None
        self.release = -1


def find_frame(frames, key):
    for i, frame in enumerate(frames):
        if frame.key == key:
            return i
    raise ValueError("fault names frame {} which is not in the stream".format(key))


def fault_key(fault):
    frame = fault.get("frame", "g")
    if frame == "g":
        return ("g", int(fault["slot"]), 0)
    return ("z", int(fault["slot"]), int(frame))


def apply_faults(units, faults, rng, timeout, skew, jitter):
    long_wait = 3 * timeout
    for fault in faults:
        r = int(fault["unit"])
        kind = fault["kind"]
        if kind == "omit_slot":
            continue
        frames = units[r]
        i = find_frame(frames, fault_key(fault))
        frame = frames[i]
        if kind == "drop_beat":
            beat = int(fault.get("beat", len(frame.words) // 2))
            if not 1 <= beat < len(frame.words):
                raise ValueError("drop_beat must name a payload beat")
            del frame.words[beat]
            del frame.last[beat]
        elif kind == "extra_beat":
            count = int(fault.get("beats", 1))
            junk = [int(w) for w in rng.integers(0, 1 << 63, count, dtype=np.uint64)]
            frame.words[-1:-1] = junk
            frame.last[-1:-1] = [False] * count
        elif kind == "length":
            beats = int(fault["beats"])
            have = len(frame.words) - 1
            if beats < have:
                del frame.words[1 + beats:]
                del frame.last[1 + beats:]
                frame.last[-1] = True
            else:
                frame.words[-1:-1] = [int(w) for w in rng.integers(0, 1 << 63, beats - have, dtype=np.uint64)]
                frame.last[-1:-1] = [False] * (beats - have)
        elif kind == "omit":
            del frames[i]
        elif kind == "delay":
            frame.delay = int(fault.get("cycles", long_wait))
            frame.late = True
        elif kind == "hold":
            frame.delay = int(fault["cycles"])
        elif kind == "pause":
            frame.stall_after = int(fault.get("after", 40))
            frame.stall_cycles = int(fault["cycles"])
            if not 0 <= frame.stall_after < len(frame.words) - 2:
                raise ValueError("pause must stop inside the payload, before its last beat")
        elif kind == "stall":
            frame.stall_after = int(fault.get("after", 40))
            frame.stall_cycles = int(fault.get("cycles", long_wait))
            frame.late = True
            if not 0 <= frame.stall_after < len(frame.words) - 2:
                raise ValueError("stall must stop inside the payload, before its last beat")
        elif kind == "release":
            frame.release = int(fault["cycle"])
        elif kind == "counted_late":
            frame.late = True
        elif kind == "dribble":
            every = int(fault.get("every", 16))
            cycles = int(fault["cycles"])
            if every < 1 or not 0 < cycles < timeout:
                raise ValueError("dribble pauses must be shorter than LATE_TIMEOUT")
            until = fault.get("until")
            tail = None
            if until:
                edge = {"header": 0, "last": 1}[until.get("edge", "header")]
                tail = (int(until["unit"]), fault_key(until), edge, int(until["cycles"]))
            frame.dribble = (every, cycles, tail)
        elif kind == "bad_header":
            beats = int(fault.get("beats", 8))
            tag = int(fault.get("tag", frame.words[0] >> 4 & 0xF))
            head = ru.header(int(fault.get("header_kind", 2)), tag, int(fault.get("blk", 0)), 0)
            junk = [int(w) for w in rng.integers(0, 1 << 63, beats, dtype=np.uint64)]
            bogus = UnitFrame(("bad", r, i), [head] + junk, 0)
            frames.insert(i, bogus)
        else:
            raise ValueError("unknown fault kind {}".format(kind))
        if kind in ("delay", "stall") and max(frame.delay, frame.stall_cycles) < 2 * timeout:
            raise ValueError("a late fault must wait at least twice LATE_TIMEOUT")
        if kind in ("hold", "pause") and int(fault["cycles"]) + max(skew) + jitter > 3 * timeout // 4:
            raise ValueError("a hold or pause must end well within LATE_TIMEOUT")

    # A unit that skips a slot comes back in a known state of the combiner.
    # By default it returns at the slot boundary: its next header waits until
    # the others' last frame of the skipped slot has surely timed out, and
    # the others wait for that header. With "return": "early" it comes back
    # while the others' G frame of the skipped slot is being discarded.
    skips = []
    for fault in faults:
        if fault["kind"] != "omit_slot":
            continue
        r = int(fault["unit"])
        si = int(fault["slot"])
        skips.append((r, si, fault, [f.key for f in units[r] if f.key[0] != "bad" and f.key[1] == si]))
        units[r][:] = [f for f in units[r] if f.key[0] == "bad" or f.key[1] != si]
    for r, si, fault, skipped in skips:
        # A run of skipped slots gates once, on the last of them
        if any(q == r and later == si + 1 for q, later, _, _ in skips):
            continue
        other = next(q for q in range(ru.NRU) if q != r)
        nxt = next((f for f in units[r] if f.key[0] != "bad" and f.key[1] > si), None)
        if nxt is None:
            continue
        if fault.get("return", "boundary") == "early":
            nxt.gate = (other, skipped[0], 0, 2 * timeout + 100)
            continue
        # "with_last" comes back while the others' last frame of the slot
        # is still awaited, so a run of absent units ends before the next slot.
        nxt.gate = (other, skipped[-1], 0, GATE_GUARD if fault.get("return") == "with_last" else 4 * timeout)
        for q in range(ru.NRU):
            keys = [f.key for f in units[q]]
            if q != r and skipped[-1] in keys and keys.index(skipped[-1]) + 1 < len(keys):
                units[q][keys.index(skipped[-1]) + 1].gate = (r, nxt.key, 0, GATE_GUARD)


def add_gates(units):
    """Hold the other units' frame after each late frame until the late unit has sent it."""
    for r in range(ru.NRU):
        for frame in units[r]:
            if not frame.late:
                continue
            for q in range(ru.NRU):
                if q == r:
                    continue
                keys = [f.key for f in units[q]]
                if frame.key in keys:
                    j = keys.index(frame.key) + 1
                    if j < len(units[q]) and units[q][j].gate is None:
                        units[q][j].gate = (r, frame.key, 1, GATE_GUARD)


def build(case):
    rng = np.random.default_rng(int(case.get("seed", 1)))
    slots = gen.expand_slots(case)
    opts = dict(RU_DEFAULTS)
    opts.update(case.get("ru", {}))
    timeout = int(opts["late_timeout"])
    if max(opts["skew"]) + opts["jitter"] >= timeout // 2:
        raise ValueError("skew and jitter must stay below half of LATE_TIMEOUT")

    data = [draw_slot(rng, slot, opts["gain_db"]) for slot in slots]
    pushes = [gen.descriptor(slot, data[i].noise_var).words() for i, slot in enumerate(slots)]

    # frames of each unit in slot order
    units = [[] for _ in range(ru.NRU)]
    for i, slot in enumerate(slots):
        tag = i % 16
        for r in range(ru.NRU):
            extra = int(opts["exp_extra"][r])
            if opts["exp_extra_random"]:
                extra = extra + rng.integers(0, opts["exp_extra_random"] + 1, slot["n"])
            ent_re, ent_im = ru.partial_gram(data[i].h_re, data[i].h_im, r)
            ent_re, ent_im = ent_re << opts["value_shift"][r], ent_im << opts["value_shift"][r]
            words, e = ru.g_frame(ent_re, ent_im, tag, extra)
            units[r].append(UnitFrame(("g", i, 0), words, e))
        for b, blk in enumerate(data[i].blocks):
            for r in range(ru.NRU):
                extra = int(opts["exp_extra"][r])
                if opts["exp_extra_random"]:
                    extra = extra + rng.integers(0, opts["exp_extra_random"] + 1, slot["n"])
                z_re, z_im = ru.partial_mf(data[i].h_re, data[i].h_im, blk["y_re"], blk["y_im"], r)
                z_re, z_im = z_re << opts["value_shift"][r], z_im << opts["value_shift"][r]
                words, e = ru.z_frame(z_re, z_im, tag, b, extra)
                units[r].append(UnitFrame(("z", i, b), words, e))

    apply_faults(units, case.get("ru_faults", []), rng, timeout, opts["skew"], opts["jitter"])
    add_gates(units)

    streams = []
    late = set()
    for r in range(ru.NRU):
        beats = []
        for j, frame in enumerate(units[r]):
            beats.extend(zip(frame.last, frame.words))
            if frame.late:
                late.add((r, j))
        streams.append(beats)
    res = ru.run(pushes, streams, late)
    return slots, data, pushes, units, streams, res, opts


def cycle_limit(units, res, opts):
    total = 20000
    for r in range(ru.NRU):
        cycles = sum(len(f.words) + f.delay + f.stall_cycles + (f.gate[3] if f.gate else 0) for f in units[r])
        cycles += max([f.release for f in units[r]] + [0])
        total = max(total, 20000 + 2 * cycles)
    for blk in res.blocks:
        desc = res.slots[blk["slot"]]
        total += desc.passes * (8 * desc.n + 260) + desc.n * 2
    total += 3 * opts["late_timeout"] * (1 + sum(res.counters["RU_LATE%d" % r] for r in range(ru.NRU)))
    return 2 * total


def ru_span(units, opts):
    """Cycles from the first header to the last TLAST when only the first late frame waits.

    A quarter is added for the random gaps.
    """
    beats = max(sum(len(f.words) for f in frames) for frames in units)
    frames = max(len(frames) for frames in units)
    wait = opts["late_timeout"] + max(opts["skew"]) + opts["jitter"] * frames
    return beats + beats // 4 + wait + 100


def bound_lines(case, res, opts):
    """Progress bounds to check at the ports, from the interface's rules.

    A check names the k-th rise of irq with only RU_LATE enabled. "header"
    measures it from the first header of the named frame or a later one, the
    frame being awaited by then. The case lets the timer start either only
    18N + 1 cycles after that header ("hold") or at the header ("show"). With
    "show" the case can give the least wait as "timeout", when no unit may
    count late before the timer has run out, or in cycles, for example up to
    the header of a unit that must not count late.
    "rise" measures it from the rise before, when exactly one unit is present
    from the cycle after that erase. The frame may go sooner, when the units
    that are present have all shown it, unless the case gives the least wait
    as "timeout" (the timer starts at once) or "hold" (the timer starts only
    18N + 1 cycles later, a unit discarding all along).
    """
    timeout = int(opts["late_timeout"])
    lines = []
    for bound in case.get("bounds", []):
        rise = int(bound["rise"])
        si = int(bound["slot"])
        wait = 18 * res.slots[si].n + 1 + timeout
        if bound["from"] == "header":
            frame = bound.get("frame", "g")
            kind, blk = (0, 0) if frame == "g" else (1, int(frame))
            if bound.get("timer", "hold") == "show":
                least = bound.get("min", "none")
                low = least if isinstance(least, int) else {"none": 0, "timeout": timeout}[least]
                high = timeout + 2
            else:
                low, high = wait, wait + 3
            lines.append("bound_header %d %d %d %d %d %d" % (
                res.slots[si].tag, kind, blk, rise, low, high + PORT_SLACK))
        elif bound["from"] == "rise":
            # The marks are set by the earlier erase and the next frame is
            # awaited within AWAIT_CYCLES of it.
            low = {"none": 0, "timeout": timeout, "hold": wait}[bound.get("min", "none")]
            lines.append("bound_rise %d %d %d" % (rise, low, AWAIT_CYCLES + wait + 3))
        else:
            raise ValueError("unknown bound {}".format(bound["from"]))
    return lines


def exponent_range(exponent):
    """The lowest and highest exponent of a frame's subcarriers."""
    if np.ndim(exponent):
        return [int(np.min(exponent)), int(np.max(exponent))]
    return int(exponent)


def write(outdir, slots, pushes, units, streams, res, opts, case):
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "desc.txt"), "w") as f:
        for words, rej in zip(pushes, res.rejected):
            f.write(" ".join("%08x" % w for w in words) + (" E" if rej else "") + "\n")
    for r in range(ru.NRU):
        with open(os.path.join(outdir, "ru%d.txt" % r), "w") as f:
            for last, data in streams[r]:
                f.write("%d %016x\n" % (last, data))

    # frame timing: index, delay, stall, and the gate as unit, frame, edge, cycles
    with open(os.path.join(outdir, "timing.txt"), "w") as f:
        f.write("timeout %d\n" % opts["late_timeout"])
        f.write("cycle_limit %d\n" % cycle_limit(units, res, opts))
        f.write("jitter %d\n" % opts["jitter"])
        if opts["line_rate"]:
            f.write("ru_span %d\n" % ru_span(units, opts))
        f.write("gap %d\n" % opts["gap_pct"])
        for r in range(ru.NRU):
            f.write("skew %d %d\n" % (r, opts["skew"][r]))
        for r in range(ru.NRU):
            for j, frame in enumerate(units[r]):
                if not (frame.delay or frame.stall_after >= 0 or frame.gate):
                    continue
                gate = (-1, -1, 0, 0)
                if frame.gate:
                    q, key, edge, guard = frame.gate
                    gate = (q, [fr.key for fr in units[q]].index(key), edge, guard)
                f.write("frame %d %d %d %d %d %d %d %d %d\n" % (
                    (r, j, frame.delay, frame.stall_after, frame.stall_cycles) + gate))
        for r in range(ru.NRU):
            for j, frame in enumerate(units[r]):
                if not frame.dribble:
                    continue
                every, cycles, tail = frame.dribble
                gate = (-1, -1, 0, 0)
                if tail:
                    q, key, edge, guard = tail
                    gate = (q, [fr.key for fr in units[q]].index(key), edge, guard)
                f.write("dribble %d %d %d %d %d %d %d %d\n" % ((r, j, every, cycles) + gate))
        for r in range(ru.NRU):
            for j, frame in enumerate(units[r]):
                if frame.release >= 0:
                    f.write("release %d %d %d\n" % (r, j, frame.release))
        for line in bound_lines(case, res, opts):
            f.write(line + "\n")

    with open(os.path.join(outdir, "llr.txt"), "w") as f:
        for tid, tuser, last, data in res.llr:
            f.write("%x %03x %d %016x\n" % (tid, tuser, last, data))
    with open(os.path.join(outdir, "status.txt"), "w") as f:
        for tag, blk, gamma, rho in res.status:
            f.write(" ".join("%x" % v for v in [tag, blk] + list(gamma) + list(rho)) + "\n")
    with open(os.path.join(outdir, "counters.txt"), "w") as f:
        for name, value in res.counters.items():
            f.write("%s %d\n" % (name, value))

    meta = dict(
        name=os.path.splitext(os.path.basename(case.get("_path", "case")))[0],
        description=case.get("description", ""),
        pushes=len(pushes),
        late_timeout=opts["late_timeout"],
        slots=[dict(tag=d.tag, n=d.n, cp=d.cp, passes=d.passes, blocks=d.nblk, mask=d.mask, mod=d.mods,
                    noise_var=d.noise_var) for d in res.slots],
        blocks=len(res.blocks),
        block_list=[[b["tag"], b["blk"], int(b["erased"])] for b in res.blocks],
        erased_blocks=sum(int(b["erased"]) for b in res.blocks),
        frame_exponents=[[exponent_range(fr.exponent) for fr in units[r]] for r in range(ru.NRU)],
        block_exponents=sorted({v for b in res.blocks if not b["erased"] for v in b["s"]}),
        frame_log=[list(entry) for entry in res.frame_log],
        ru_beats=[len(s) for s in streams],
        llr_beats=len(res.llr),
        status_updates=len(res.status),
        cycle_limit=cycle_limit(units, res, opts),
    )
    text = json.dumps(meta, indent=1)
    text = re.sub(r"\[[\d\s,.-]*\]", lambda m: re.sub(r"\s+", "", m.group(0)).replace(",", ", "), text)
    with open(os.path.join(outdir, "meta.json"), "w") as f:
        f.write(text + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    with open(args.case) as f:
        case = json.load(f)
    case["_path"] = args.case
    slots, data, pushes, units, streams, res, opts = build(case)
    write(args.out, slots, pushes, units, streams, res, opts, case)
    late = {r: res.counters["RU_LATE%d" % r] for r in range(ru.NRU)}
    frame = {r: res.counters["RU_FRAME%d" % r] for r in range(ru.NRU)}
    print("%s: %d slots, %d blocks (%d erased), %d LLR beats, RU_LATE %s, RU_FRAME %s" % (
        args.case, len(res.slots), len(res.blocks), sum(int(b["erased"]) for b in res.blocks), len(res.llr),
        [late[r] for r in range(ru.NRU)], [frame[r] for r in range(ru.NRU)]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
