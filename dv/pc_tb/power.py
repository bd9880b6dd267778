#!/usr/bin/env python3
"""Write power.txt of a precoder case: the model's accumulators of every loaded slot."""

import argparse
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "pc_model"))

import gen  # noqa: E402
from pcmodel import tlm  # noqa: E402


def power_lines(case):
    """One line per loaded slot, TAG LOG2N R P0..P63 ACC0..ACC63, and a reset line at each reset."""
    marks = []
    reset = tlm.Precoder.reset

    # The slot list runs on through resets, so note where each reset falls.
    def marked_reset(model):
        if model.started:
            marks.append(len(model.slots))
        reset(model)

    tlm.Precoder.reset = marked_reset
    try:
        model = gen.generate(case).model
    finally:
        tlm.Precoder.reset = reset

    lines = []
    for index, slot in enumerate(model.slots):
        while marks and marks[0] == index:
            lines.append("reset")
            marks.pop(0)
        if slot.prep is None:
            continue
        fields = ["{:x}".format(slot.tag), str(slot.desc.nlog), str(slot.prep.r)]
        fields += ["{:04x}".format(limit) for limit in slot.limits]
        fields += ["{:014x}".format(acc) for acc in slot.prep.acc]
        lines.append(" ".join(fields))
    lines += ["reset"] * len(marks)
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.case) as f:
        case = json.load(f)
    lines = power_lines(case)
    with open(os.path.join(args.out, "power.txt"), "w") as f:
        f.write("".join(line + "\n" for line in lines))


if __name__ == "__main__":
    main()
