#!/usr/bin/env python3
"""Write the precoder cases damage_SEED.json: random slots, each with one kind of stream damage drawn on the seed."""

import argparse
import json
import os
import random

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "tests", "cases", "pc")
SEEDS = (201, 205, 210)
SLOTS = 8
KINDS = ["clean", "clean", "erase", "short", "long", "chn_behind", "sym_short", "sym_long", "sym_behind", "blk_ahead"]


def case_for(seed):
    rng = random.Random(seed)
    slots = []
    for _ in range(SLOTS):
        n = rng.choice([64, 128, 256])
        slots.append(dict(n=n, blocks=rng.randint(1, 5), mask=rng.choice([255, rng.randint(1, 255)]),
                          spread_db=round(rng.uniform(0, 20), 1)))
    steps = []
    for i, slot in enumerate(slots):
        n, blocks = slot["n"], slot["blocks"]
        kind = rng.choice(KINDS)
        steps.append(dict(push=i))

        # channel packet
        if kind == "erase":
            steps.append(dict(chn=i, beats=1))
        elif kind == "short":
            steps.append(dict(chn=i, beats=rng.randint(2, 64 * n - 1)))
        elif kind == "long":
            steps.append(dict(chn=i, beats=64 * n + rng.randint(1, 100)))
        elif kind == "chn_behind" and i > 0:
            steps += [dict(chn=i, tag_add=-1, beats=rng.randint(1, 300)), dict(chn=i)]
        else:
            steps.append(dict(chn=i))

        # symbol blocks
        for b in range(blocks):
            if kind == "sym_short" and b == 0:
                steps.append(dict(blk=i, block=b, beats=rng.randint(1, n - 1)))
            elif kind == "sym_long" and b == blocks - 1:
                steps.append(dict(blk=i, block=b, beats=n + rng.randint(1, 50)))
            elif kind == "sym_behind" and b == 0 and i > 0:
                steps += [dict(blk=i, block=0, tag_add=-1, beats=rng.randint(1, 40)), dict(blk=i, block=b)]
            elif kind == "blk_ahead" and b == 0 and blocks > 1:
                continue
            else:
                steps.append(dict(blk=i, block=b))
    steps += [dict(drain=1), dict(checks=1)]
    return slots, steps


def write(seed, path):
    slots, steps = case_for(seed)
    lines = ["{"]
    lines.append(' "description": "Random slots, each with one kind of stream damage drawn on seed {}; '
                 'written by dv/pc_tb/damage_cases.py",'.format(seed))
    lines.append(' "seed": {},'.format(seed))
    lines.append(' "slots": [')
    lines += ["  " + json.dumps(s) + ("," if j < len(slots) - 1 else "") for j, s in enumerate(slots)]
    lines.append(" ],")
    lines.append(' "steps": [')
    lines += ["  " + json.dumps(s) + ("," if j < len(steps) - 1 else "") for j, s in enumerate(steps)]
    lines.append(" ]")
    lines.append("}")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=CASES)
    args = parser.parse_args()
    for seed in SEEDS:
        write(seed, os.path.join(args.out, "damage_{}.json".format(seed)))


if __name__ == "__main__":
    main()
