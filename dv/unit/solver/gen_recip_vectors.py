#!/usr/bin/env python3
"""Reciprocal test vectors from the reference model."""

import argparse
import os
import random

from bzmodel import arith


def operands(rng, count):
    ops = [(1 << 16, 0), ((1 << 17) - 1, 0), (1 << 16, -128), ((1 << 17) - 1, 127)]
    for i in range(128):
        base = (1 << 16) + 512 * i
        ops += [(base, -16), (base + 511, -1), (base + 256, 5)]
    while len(ops) < count:
        ops.append((rng.randrange(1 << 16, 1 << 17), rng.randrange(-60, 30)))
    return ops


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "recip.hex"), "w") as handle:
        for m, e in operands(rng, args.count):
            rm, re_ = arith.recip((m, e))
            # exponents outside 8 bits wrap, as in the hardware
            word = (m << 33) | ((e & 0xFF) << 25) | (rm << 8) | (re_ & 0xFF)
            handle.write(f"{word:013x}\n")
    with open(os.path.join(args.out, "recip_count.txt"), "w") as handle:
        handle.write(f"{args.count}\n")


if __name__ == "__main__":
    main()
