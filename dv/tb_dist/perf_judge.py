#!/usr/bin/env python3
"""Judge the line-rate runs of the distributed build against their targets."""

import argparse
import json
import re
import sys

MAX_RU_STALL = 0
MIN_SOLVER_BUSY = 85.0
MAX_LATENCY = 12000

PATTERNS = {
    "stall": r"\[meas\] case (\S+): radio-unit backpressure (\d+) cycles after the first beat "
             r"\(units (\d+) (\d+) (\d+) (\d+)\)$",
    "pace": r"\[meas\] case (\S+): (\w+) pacing, z frames behind their release (\d+) (\d+) (\d+) (\d+), "
            r"by at most (\d+) cycles$",
    "summary": r"\[meas\] case (\S+): block latency over (\d+) blocks: mean (\d+), max (\d+) \(tag (\d+) blk (\d+)\)$",
    "none": r"\[meas\] case (\S+): no block latency measured$",
    "block": r"\[meas\] block tag (\d+) blk (\d+) latency (-?\d+) cycles$",
    "held": r"\[meas\] unit (\d) held for (\d+) cycles up to cycle (\d+), (G|z) frame tag (\d+) blk (\d+)$",
    "busy": r"\[perf\] solver busy ([\d.]+)% \((\d+) subcarriers in (\d+) cycles\)$",
    "fifo": r"\[perf\] transform stalls on the LLR FIFO (\d+) cycles, waits for scalars (\d+) cycles$",
}


def parse(path):
    found = {key: [] for key in PATTERNS}
    bad = []
    passed = False
    with open(path, errors="replace") as f:
        for line in f:
            line = line.strip()
            if re.search(r"\[tbd\] case \S+: PASSED$", line):
                passed = True
            if not line.startswith(("[meas]", "[perf]")):
                continue
            for key, pattern in PATTERNS.items():
                match = re.match(pattern, line)
                if match:
                    found[key].append(match.groups())
                    break
            else:
                bad.append(line)
    return found, bad, passed


def judge(run, log, meta_path):
    """One table row and the list of misses of one run."""
    misses = []
    try:
        with open(meta_path) as f:
            meta = json.load(f)
        expected_blocks = meta["blocks"] - meta["erased_blocks"]
        shape = "%d %d %d" % (meta["slots"][0]["n"], max(s["passes"] for s in meta["slots"]), meta["blocks"])
    except (OSError, ValueError, KeyError) as err:
        return "%-24s case files missing (%s)" % (run, err), ["no case"]
    try:
        found, bad, passed = parse(log)
    except OSError as err:
        return "%-24s no log (%s)" % (run, err), ["no log"]

    for line in bad:
        misses.append("unparsed line: " + line)
    for key in ("stall", "pace", "busy", "fifo"):
        if len(found[key]) != 1:
            misses.append("%d '%s' lines, expected one" % (len(found[key]), key))
    if len(found["summary"]) != 1:
        misses.append("no block latency summary")
    if not passed:
        misses.append("the testbench did not pass (LLR, status or counter mismatch, or a failed check)")

    stall = int(found["stall"][0][1]) if found["stall"] else None
    busy = float(found["busy"][0][0]) if found["busy"] else None
    fifo = int(found["fifo"][0][0]) if found["fifo"] else None
    behind = int(found["pace"][0][6]) if found["pace"] else None
    latencies = [int(g[2]) for g in found["block"]]
    worst = max(latencies) if latencies else None
    mean = sum(latencies) // len(latencies) if latencies else None

    if stall is not None and stall > MAX_RU_STALL:
        misses.append("radio-unit backpressure %d cycles, target %d" % (stall, MAX_RU_STALL))
    if busy is not None and busy < MIN_SOLVER_BUSY:
        misses.append("solver busy %.1f %%, target at least %.0f %%" % (busy, MIN_SOLVER_BUSY))
    if len(latencies) != expected_blocks:
        misses.append("%d block latencies, expected %d" % (len(latencies), expected_blocks))
    over = [g for g in found["block"] if int(g[2]) > MAX_LATENCY]
    for tag, blk, lat in over:
        misses.append("block tag %s blk %s latency %s cycles, target %d" % (tag, blk, lat, MAX_LATENCY))
    if found["summary"] and worst is not None and int(found["summary"][0][3]) != worst:
        misses.append("latency summary %s differs from the worst block %d" % (found["summary"][0][3], worst))

    def show(value, fmt="%s"):
        return "-" if value is None else fmt % value

    row = "%-24s %-11s %9s %9s %9s %9s %8s %6s %s" % (
        run, shape, show(stall), show(behind), show(mean), show(worst), show(busy, "%.1f%%"), show(fifo),
        "PASSED" if not misses else "FAILED")
    return row, misses


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="RUN=LOG=META triples")
    args = parser.parse_args(argv)
    print("%-24s %-11s %9s %9s %9s %9s %8s %6s %s" % ("run", "N pass blk", "ru-stall", "behind", "mean-lat",
                                                     "max-lat", "busy", "fifo", "result"))
    failed = 0
    notes = []
    for entry in args.runs:
        run, log, meta = entry.split("=")
        row, misses = judge(run, log, meta)
        print(row)
        if misses:
            failed += 1
            notes.extend("  %s: %s" % (run, m) for m in misses)
    for note in notes:
        print(note)
    print("targets: no radio-unit backpressure, solver busy at least %.0f %%, every block within %d cycles, "
          "every LLR as the model" % (MIN_SOLVER_BUSY, MAX_LATENCY))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
