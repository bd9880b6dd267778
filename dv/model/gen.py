#!/usr/bin/env python3
"""Write the stimulus and expected results of one test case."""

import argparse
import json
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bzmodel import channel as C  # noqa: E402
from bzmodel import tlm  # noqa: E402

NCODE = {64: 0, 128: 1, 256: 2}
SLOT_DEFAULTS = dict(n=64, cp=None, passes=1, blocks=2, mask=0xFF, mod=0, snr_db=20.0, spread_db=0.0,
                     user_db=None, taps=3, noise_var=None, clone=(), ant_gap=0)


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


def descriptor(slot, noise_var):
    return tlm.Descriptor(NCODE.get(slot["n"], 3), slot["cp"], slot["passes"], slot["blocks"], slot["mask"],
                          slot["mod"], noise_var)


def packet(last, user, lanes):
    return dict(last=np.asarray(last, dtype=bool), user=np.full(len(last), user, dtype=np.int64),
                lanes=np.asarray(lanes, dtype=np.uint32))


def random_lanes(rng, count):
    return rng.integers(0, 1 << 32, (count, 8), dtype=np.uint64).astype(np.uint32)


def set_length(pkt, rng, beats):
    have = len(pkt["last"])
    if beats <= have:
        lanes = pkt["lanes"][:beats]
    else:
        lanes = np.concatenate([pkt["lanes"], random_lanes(rng, beats - have)])
    last = np.zeros(beats, dtype=bool)
    last[-1] = True
    return packet(last, pkt["user"][0], lanes)


def find(packets, key):
    for i, pkt in enumerate(packets):
        if pkt.get("key") == key:
            return i
    raise ValueError("fault names packet {} which is not in the stream".format(key))


def fault_tag(fault):
    if "tag" in fault:
        return int(fault["tag"]) & 0xF
    return int(fault["tag_slot"]) % 16


def apply_faults(packets, faults, rng, key_of, default_beats, user_of):
    for fault in faults:
        key = key_of(fault)
        i = find(packets, key)
        kind = fault["kind"]
        pkt = packets[i]
        full = len(pkt["last"])
        if kind == "lost_tlast":
            pkt["last"] = pkt["last"].copy()
            pkt["last"][-1] = False
        elif kind in ("early_tlast", "short"):
            new = set_length(pkt, rng, int(fault.get("beats", full // 2 if kind == "early_tlast" else full - 8)))
            new["key"] = key
            packets[i] = new
        elif kind in ("extra", "long"):
            new = set_length(pkt, rng, full + int(fault.get("beats", 8)))
            new["key"] = key
            packets[i] = new
        elif kind == "omit":
            del packets[i:i + int(fault.get("count", 1))]
        elif kind == "insert":
            beats = int(fault.get("beats", default_beats(fault)))
            last = np.zeros(beats, dtype=bool)
            last[-1] = True
            new = packet(last, user_of(fault_tag(fault), fault), random_lanes(rng, beats))
            packets.insert(i + (1 if fault.get("where", "after") == "after" else 0), new)
        else:
            raise ValueError("unknown fault kind {}".format(kind))
    return packets


def build(case):
    rng = np.random.default_rng(int(case.get("seed", 1)))
    slots = expand_slots(case)

    # data
    data = []
    for slot in slots:
        data.append(C.Slot(rng, slot["n"], slot["mask"], slot["mod"], slot["blocks"], snr_db=slot["snr_db"],
                           spread_db=slot["spread_db"], user_db=slot["user_db"], taps=slot["taps"], cp=slot["cp"],
                           noise_var=slot["noise_var"], clone=slot["clone"],
                           inactive_full=slot.get("inactive_full", False)))

    # descriptor pushes
    rejects = {}
    for rej in case.get("rejects", []):
        rejects.setdefault(int(rej["before"]), []).append(rej)
    pushes = []
    expect_reject = []
    for i, slot in enumerate(slots + [None]):
        for rej in rejects.get(i, []):
            src = dict(slots[min(i, len(slots) - 1)])
            src.update(rej.get("set", {}))
            noise = rej.get("set", {}).get("noise_var", data[min(i, len(slots) - 1)].noise_var)
            desc = descriptor(src, int(noise))
            pushes.append(desc.words())
            expect_reject.append(True)
        if slot is not None:
            pushes.append(descriptor(slot, data[i].noise_var).words())
            expect_reject.append(False)

    # channel stream
    chn_packets = []
    for i, slot in enumerate(slots):
        junk = rng.integers(0, 1 << 32, (slot["n"] * 64, 8), dtype=np.uint64)
        lanes = tlm.encode_channel(data[i].h_re, data[i].h_im, junk)
        last = np.zeros(len(lanes), dtype=bool)
        last[-1] = True
        pkt = packet(last, i % 16, lanes)
        pkt["key"] = (i,)
        chn_packets.append(pkt)
    chn_packets = apply_faults(chn_packets, case.get("chn_faults", []), rng, lambda f: (int(f["slot"]),),
                               lambda f: 64 * slots[int(f["slot"])]["n"], lambda tag, f: tag)

    # antenna stream
    ant_packets = []
    for i, slot in enumerate(slots):
        for b, blk in enumerate(data[i].blocks):
            lanes = tlm.encode_antenna(blk["y_re"], blk["y_im"])
            last = np.zeros(len(lanes), dtype=bool)
            last[-1] = True
            pkt = packet(last, ((i % 16) << 4) | b, lanes)
            pkt["key"] = (i, b)
            ant_packets.append(pkt)
    ant_packets = apply_faults(ant_packets, case.get("ant_faults", []), rng,
                               lambda f: (int(f["slot"]), int(f["block"])),
                               lambda f: 8 * slots[int(f["slot"])]["n"],
                               lambda tag, f: (tag << 4) | (int(f.get("blk", 0)) & 0xF))

    def stream(packets):
        return tlm.Stream.concat([tlm.Stream(p["last"], p["user"], p["lanes"]) for p in packets])

    chn = stream(chn_packets)
    ant = stream(ant_packets)
    res = tlm.run(pushes, chn, ant)
    if res.rejected != expect_reject:
        raise tlm.CaseError("descriptor validity differs from the case's rejects: {}".format(res.rejected))
    return slots, data, pushes, chn, ant, res


def lane_hex(lanes):
    return ["".join("%08x" % w for w in row[::-1]) for row in lanes.tolist()]


def cycle_limit(res):
    total = 20000
    for desc in res.slots:
        total += 64 * desc.n + 20
    for blk in res.blocks:
        desc = res.slots[blk["slot"]]
        total += 8 * desc.n + desc.passes * (8 * desc.n + 260) + desc.n * 2
    return 2 * total


def write(outdir, slots, pushes, chn, ant, res, case):
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "desc.txt"), "w") as f:
        for words, rej in zip(pushes, res.rejected):
            f.write(" ".join("%08x" % w for w in words) + (" E" if rej else "") + "\n")
    with open(os.path.join(outdir, "chn.txt"), "w") as f:
        for last, user, data in zip(chn.last.tolist(), chn.user.tolist(), lane_hex(chn.lanes)):
            f.write("%d %x %s\n" % (last, user & 0xF, data))
    with open(os.path.join(outdir, "ant.txt"), "w") as f:
        for last, user, data in zip(ant.last.tolist(), ant.user.tolist(), lane_hex(ant.lanes)):
            f.write("%d %02x %s\n" % (last, user & 0xFF, data))
    with open(os.path.join(outdir, "ant_gap.txt"), "w") as f:
        for slot in slots:
            f.write("%d\n" % int(slot["ant_gap"]))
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
        slots=[dict(tag=d.tag, n=d.n, cp=d.cp, passes=d.passes, blocks=d.nblk, mask=d.mask, mod=d.mods,
                    noise_var=d.noise_var, block_period_cycles=(d.n + d.cp) * 15.625,
                    ant_gap_cycles=int(slot["ant_gap"])) for d, slot in zip(res.slots, slots)],
        blocks=len(res.blocks),
        block_list=[[b["tag"], b["blk"], int(b["erased"])] for b in res.blocks],
        erased_blocks=sum(int(b["erased"]) for b in res.blocks),
        n_values=sorted({d.n for d in res.slots}),
        max_passes=max(d.passes for d in res.slots),
        chn_beats=len(chn),
        ant_beats=len(ant),
        llr_beats=len(res.llr),
        status_updates=len(res.status),
        cycle_limit=cycle_limit(res),
        llr_sat_all_passes=[sum(b.get("sat_all", [0] * 8)[u] for b in res.blocks) for u in range(8)],
        push_rule="push a descriptor only while QUEUE.full is clear; lines marked E must fail",
    )
    text = json.dumps(meta, indent=1)
    # keep number lists on one line
    text = re.sub(r"\[[\d\s,.-]*\]", lambda m: re.sub(r"\s+", "", m.group(0)).replace(",", ", "), text)
    with open(os.path.join(outdir, "meta.json"), "w") as f:
        f.write(text + "\n")


def read(outdir):
    """Pushes and streams back from the files of write()."""
    pushes = []
    with open(os.path.join(outdir, "desc.txt")) as f:
        for line in f:
            words = line.split()
            pushes.append(tuple(int(w, 16) for w in words[:4]))
    streams = []
    for name in ("chn.txt", "ant.txt"):
        last, user, lanes = [], [], []
        with open(os.path.join(outdir, name)) as f:
            for line in f:
                bit, tuser, data = line.split()
                last.append(bit == "1")
                user.append(int(tuser, 16))
                lanes.append([int(data[56 - 8 * a:64 - 8 * a], 16) for a in range(8)])
        streams.append(tlm.Stream(last, user, np.array(lanes, dtype=np.uint32).reshape(-1, 8)))
    return pushes, streams[0], streams[1]


def write_trace(outdir, res):
    """Per-pass scalars of every non-erased block, for debugging."""
    rows = []
    for blk in res.blocks:
        if blk["erased"]:
            continue
        for p, sc in enumerate(blk["scalars"]):
            rows.append(dict(tag=blk["tag"], blk=blk["blk"], passno=p + 1, lu=sc["lu"], tsum=sc["tsum"],
                             gamma=sc["gm"], ig=sc["ig"], b=sc["b"], rho=sc["rho"], pivots=sc["pivots"]))
    with open(os.path.join(outdir, "trace.json"), "w") as f:
        json.dump(rows, f)
        f.write("\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--trace", action="store_true", help="also write the per-pass scalars to trace.json")
    args = parser.parse_args(argv)
    with open(args.case) as f:
        case = json.load(f)
    case["_path"] = args.case
    slots, data, pushes, chn, ant, res = build(case)
    write(args.out, slots, pushes, chn, ant, res, case)
    if args.trace:
        write_trace(args.out, res)
    print("%s: %d slots, %d blocks (%d erased), %d LLR beats" % (
        args.case, len(res.slots), len(res.blocks), sum(int(b["erased"]) for b in res.blocks), len(res.llr)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
