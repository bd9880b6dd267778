#!/usr/bin/env python3
"""Judge the paced runs of measure-perf against the line-rate targets."""

import argparse
import json
import os
import re
import sys

PATTERNS = dict(
    passed=r"\[tb\] case {case}: PASSED",
    stall=r"\[meas\] case {case}: antenna backpressure \d+ cycles, (\d+) after the first antenna beat",
    latency=r"\[meas\] case {case}: block latency over (\d+) blocks: mean \d+, max (\d+)",
    busy=r"\[perf\] solver busy ([0-9.]+)%",
)


# The case's metadata, the simulator's log and its exit status. Raises
# OSError or ValueError when any of them is missing or unreadable.
def read_run(build, case):
    with open(os.path.join(build, "cases", case, "meta.json")) as f:
        meta = json.load(f)
    with open(os.path.join(build, case + ".log")) as f:
        log = f.read()
    with open(os.path.join(build, case + ".log.rc")) as f:
        rc = int(f.read().strip())
    return meta, log, rc


def judge(case, build, max_latency, min_busy, busy_blocks, busy_passes):
    row = dict(case=case, n="-", passes="-", blocks="-", stall="-", latency="-", busy="-", misses=[])
    misses = row["misses"]

    try:
        meta, log, rc = read_run(build, case)
    except (OSError, ValueError) as err:
        misses.append("no result ({})".format(err.__class__.__name__))
        return row

    row["n"] = "/".join(str(n) for n in meta["n_values"])
    row["passes"] = meta["max_passes"]
    row["blocks"] = meta["blocks"]
    measured = meta["blocks"] - meta["erased_blocks"]

    found = {key: re.search(pattern.format(case=re.escape(case)), log) for key, pattern in PATTERNS.items()}

    # LLRs, status and counters against the model
    if rc != 0 or not found["passed"]:
        misses.append("LLR check")

    if found["stall"]:
        row["stall"] = int(found["stall"].group(1))
        if row["stall"] > 0:
            misses.append("backpressure")
    else:
        misses.append("backpressure unparsed")

    if found["latency"]:
        count, worst = int(found["latency"].group(1)), int(found["latency"].group(2))
        row["latency"] = worst
        if count != measured:
            misses.append("latency of {} of {} blocks".format(count, measured))
        elif worst > max_latency:
            misses.append("latency")
    else:
        misses.append("latency unparsed")

    # The busy target holds over a full-load run, so it is judged on long
    # runs at the most passes and only shown for the others.
    if found["busy"]:
        busy = float(found["busy"].group(1))
        judged = meta["max_passes"] >= busy_passes and meta["blocks"] >= busy_blocks
        row["busy"] = "{:.1f}%{}".format(busy, "" if judged else " *")
        if judged and busy < min_busy:
            misses.append("solver busy")
    else:
        misses.append("solver busy unparsed")
    return row


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--max-latency", type=int, required=True)
    parser.add_argument("--min-busy", type=float, required=True)
    parser.add_argument("--busy-blocks", type=int, required=True)
    parser.add_argument("--busy-passes", type=int, required=True)
    parser.add_argument("cases", nargs="+")
    args = parser.parse_args(argv)

    rows = [judge(c, args.build, args.max_latency, args.min_busy, args.busy_blocks, args.busy_passes)
            for c in args.cases]

    head = ("case", "N", "passes", "blocks", "input backpressure", "worst latency", "solver busy", "result")
    table = [head]
    for row in rows:
        result = "pass" if not row["misses"] else "FAIL: " + ", ".join(row["misses"])
        table.append((row["case"], str(row["n"]), str(row["passes"]), str(row["blocks"]), str(row["stall"]),
                      str(row["latency"]), row["busy"], result))
    widths = [max(len(line[i]) for line in table) for i in range(len(head) - 1)]
    for line in table:
        print("  ".join(cell.ljust(w) if i == 0 else cell.rjust(w) for i, (cell, w) in
                        enumerate(zip(line, widths))) + "  " + line[-1])

    failed = sum(1 for row in rows if row["misses"])
    print("targets: no backpressure after the first antenna beat, worst latency <= {} cycles, every LLR "
          "equal to the model, solver busy >= {:g}% on runs of {} or more blocks at {} passes "
          "(* shown, not judged)".format(args.max_latency, args.min_busy, args.busy_blocks, args.busy_passes))
    print("{} of {} runs meet every target".format(len(rows) - failed, len(rows)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
