#!/usr/bin/env python3
"""Write dv/tests/cases/pc/limits_close.json: per slot, two antennas whose ratios acc/P are one limit code apart.

For a pair (a, b), P[a] is set low so that a or b limits, and
P[b] = floor(acc[b] P[a] / acc[a]) + k. With k = 0 antenna b has the larger
ratio (or ties, and the lower index wins), with k = 1 antenna a has it, so
the two slots of a pair rank the same antennas both ways on the last code.
"""

import argparse
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "pc_model"))

import gen  # noqa: E402
from pcmodel import arith as A  # noqa: E402

PAIRS = [(12, 51, 0), (12, 51, 1), (0, 63, 0), (0, 63, 1), (40, 41, 0), (40, 41, 1)]
OTHERS = 65535
CASE = dict(
    seed=6,
    defaults=dict(n=64, blocks=1, snr_db=30),
)


def table_for(acc, a, b, k):
    """The limits of one slot, or None when another antenna would limit."""
    for low in (4000, 2000, 1000, 500, 250):
        limits = [OTHERS] * len(acc)
        limits[a] = low
        limits[b] = acc[b] * low // acc[a] + k
        if not 1 <= limits[b] <= 0xFFFF:
            continue
        if A.limiting_antenna(acc, limits) in (a, b):
            return limits
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(HERE, "..", "tests", "cases", "pc", "limits_close.json"))
    args = parser.parse_args()

    case = dict(CASE, slots=[dict(count=len(PAIRS))])
    draw = gen.Case(case)
    steps = []
    for i, (a, b, k) in enumerate(PAIRS):
        data = draw.channel(i)
        desc = gen.descriptor(draw.slots[i])
        acc = A.Slot(desc, data.h_re, data.h_im, [OTHERS] * 64).acc
        limits = table_for(acc, a, b, k)
        if limits is None:
            sys.exit("slot {}: no table makes antenna {} or {} limit".format(i, a, b))
        steps += [dict(limits=limits), dict(commit=1), dict(push=i), dict(chn=i), dict(blocks=i)]
        print("slot {}: antennas {} and {}, P {} and {}, limiting {}".format(i, a, b, limits[a], limits[b],
                                                                          A.limiting_antenna(acc, limits)))
    steps += [dict(drain=1), dict(checks=1)]

    lines = ["{"]
    lines.append(' "description": "Two antennas whose ratios acc/P are one limit code apart, ranked both ways; '
                 'written by dv/pc_tb/close_limits.py",')
    lines.append(' "seed": {},'.format(CASE["seed"]))
    lines.append(' "defaults": {},'.format(json.dumps(CASE["defaults"])))
    lines.append(' "slots": [{}],'.format(json.dumps(case["slots"][0])))
    lines.append(' "steps": [')
    lines += ["  " + json.dumps(step) + ("," if j < len(steps) - 1 else "") for j, step in enumerate(steps)]
    lines.append(" ]")
    lines.append("}")
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
