#!/usr/bin/env python3
"""Antenna schedule of the measure-switch runs, from each switch to a smaller N to the next."""

import argparse
import re
import sys

from perf_table import read_run

PACKET = re.compile(
    r"\[meas\] ant packet (\d+) user ([0-9a-f]+) period (\d+): late by up to (\d+) cycles, "
    r"up to (\d+) due beats waiting, held (\d+) cycles so far$")
PACKET_START = "[meas] ant packet "
RUN = (r"\[meas\] case {case}: ant stream (\d+) packets, late by up to (\d+) cycles \(packet \d+\), "
       r"up to (\d+) due beats waiting \(packet \d+\), held (\d+) cycles$")
STALL = r"\[meas\] case {case}: antenna backpressure \d+ cycles, (\d+) after the first antenna beat$"
LATENCY = r"\[meas\] case {case}: block latency over (\d+) blocks: mean \d+, max (\d+)"
PASSED = r"\[tb\] case {case}: PASSED"

# Block period in cycles, (N + N/8) x 15.625, to N
PERIOD_N = {1125: 64, 2250: 128, 4500: 256}


class Unmeasured(Exception):
    pass


def read_lines(build, case):
    try:
        meta, log, rc = read_run(build, case)
    except (OSError, ValueError) as err:
        raise Unmeasured("no result ({}: {})".format(err.__class__.__name__, err))
    return meta, log.splitlines(), rc


def find(pattern, lines, case, what):
    regex = re.compile(pattern.format(case=re.escape(case)))
    hits = [m for m in (regex.search(line) for line in lines) if m]
    if len(hits) != 1:
        raise Unmeasured("{} line found {} times".format(what, len(hits)))
    return hits[0]


def packets_of(lines):
    packets = []
    for line in lines:
        if not line.startswith(PACKET_START):
            continue
        m = PACKET.match(line)
        if not m:
            raise Unmeasured("malformed packet line: " + line)
        index, user, period, late, waiting, held = m.groups()
        if int(index) != len(packets):
            raise Unmeasured("packet {} out of order".format(index))
        if int(period) not in PERIOD_N:
            raise Unmeasured("packet {} has period {}, not a block period".format(index, period))
        packets.append(dict(tag=int(user, 16) >> 4, n=PERIOD_N[int(period)], late=int(late),
                            waiting=int(waiting), held=int(held)))
    return packets


def segments(packets):
    """Split the run at every switch to a smaller N."""
    starts = [i for i in range(1, len(packets)) if packets[i]["n"] < packets[i - 1]["n"]]
    bounds = starts + [len(packets)]
    return [(s, e) for s, e in zip(bounds, bounds[1:])]


# A run fails on a mismatch against the model, a missing, malformed or
# inconsistent line, or a latency above the limit. The held-back cycles are the
# figure of a known miss, so they are reported and not judged.
def measure(build, case, max_latency):
    meta, lines, rc = read_lines(build, case)
    problems = []
    if rc != 0 or not any(re.search(PASSED.format(case=re.escape(case)), line) for line in lines):
        problems.append("run failed (exit {}, LLRs, status or counters against the model)".format(rc))
    packets = packets_of(lines)
    count, late_max, waiting_max, held = (int(g) for g in find(RUN, lines, case, "schedule").groups())
    stall = int(find(STALL, lines, case, "backpressure").group(1))
    blocks, latency = (int(g) for g in find(LATENCY, lines, case, "latency").groups())

    if count != len(packets) or count != meta["blocks"]:
        problems.append("{} packet lines, {} packets counted, {} blocks in the case".format(
            len(packets), count, meta["blocks"]))
    if packets and (late_max != max(p["late"] for p in packets)
                    or waiting_max != max(p["waiting"] for p in packets)
                    or held != packets[-1]["held"]):
        problems.append("run figures disagree with the packet lines")
    if held != stall:
        problems.append("source counts {} held cycles, monitor {}".format(held, stall))
    if blocks != meta["blocks"] - meta["erased_blocks"]:
        problems.append("latency of {} of {} blocks".format(blocks, meta["blocks"] - meta["erased_blocks"]))
    if latency > max_latency:
        problems.append("worst latency {} above {}".format(latency, max_latency))

    spans = segments(packets)
    rows = []
    for start, end in spans:
        seg = packets[start:end]
        before = packets[start - 1]["held"]
        worst = max(range(len(seg)), key=lambda i: seg[i]["late"])
        late = [i for i in range(len(seg)) if seg[i]["late"] > 0]
        if not late:
            caught = "on schedule"
        elif late[-1] == len(seg) - 1:
            caught = "not caught up by the end of the run" if end == len(packets) else \
                "not caught up before the next switch"
        else:
            caught = "after block {}".format(late[-1] + 1)
        # Held-back cycles since the switch at the end of each slot
        steps = []
        for i in range(len(seg)):
            if i == len(seg) - 1 or seg[i + 1]["tag"] != seg[i]["tag"]:
                steps.append("{}: {}".format(i + 1, seg[i]["held"] - before))
        rows.append(dict(switch="{} to {}".format(packets[start - 1]["n"], seg[0]["n"]), at=start,
                         blocks=len(seg), held=seg[-1]["held"] - before, late=seg[worst]["late"],
                         late_at=worst + 1, waiting=max(p["waiting"] for p in seg),
                         caught=caught, steps=", ".join(steps)))
    first = packets[:spans[0][0]] if spans else packets
    lead = dict(late=max((p["late"] for p in first), default=0), held=first[-1]["held"] if first else 0)
    return dict(case=case, rows=rows, lead=lead, held=held, latency=latency, problems=problems)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--max-latency", type=int, required=True)
    parser.add_argument("cases", nargs="+")
    args = parser.parse_args(argv)

    failed = 0
    missed = 0
    for case in args.cases:
        try:
            run = measure(args.build, case, args.max_latency)
        except Unmeasured as err:
            print("{}: FAIL: {}".format(case, err))
            failed += 1
            continue
        print("{}: held back {} cycles in all, worst latency {} cycles; before the first switch late by up "
              "to {} cycles, held {}".format(case, run["held"], run["latency"], run["lead"]["late"],
                                             run["lead"]["held"]))
        for row in run["rows"]:
            print("  switch {switch} at block {at}, {blocks} blocks to the next switch or the end: held back "
                  "{held} cycles, late by up to {late} cycles (block {late_at} after the switch), up to "
                  "{waiting} due beats waiting, back on schedule {caught}".format(**row))
            print("    held back since the switch after each slot (blocks: cycles): " + row["steps"])
        if run["held"] > 0:
            missed += 1
        if run["problems"]:
            failed += 1
            print("  FAIL: " + "; ".join(run["problems"]))
    print("target: no antenna backpressure after the first beat; missed in {} of {} runs (known issue, "
          "reported, not judged)".format(missed, len(args.cases)))
    print("judged: every LLR, status and counter equal to the model, worst latency <= {} cycles, "
          "every line parsed; {} of {} runs fail".format(args.max_latency, failed, len(args.cases)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
