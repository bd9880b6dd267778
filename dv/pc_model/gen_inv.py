#!/usr/bin/env python3
"""Write input and expected output vectors of the precoder's inverse unit."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import numpy as np  # noqa: E402

from pcmodel import arith as A  # noqa: E402
from pcmodel import channel as CH  # noqa: E402

KINDS = ("random", "near_singular", "weak_alpha0", "masked")
PER_CHANNEL = 8


def draw(rng, kind, index):
    """One channel of 64 subcarriers, its mask and alpha."""
    mask = 0xFF
    alpha = CH.alpha_for(float(rng.choice([0.0, 10.0, 20.0, 30.0, 40.0])))
    kw = dict(spread_db=float(rng.uniform(0.0, 20.0)), paths=int(rng.integers(1, 8)))
    if kind == "near_singular":
        # every other one close enough to clamp pivots
        if index % 2:
            kw["near_singular"] = float(10 ** rng.uniform(-3.0, -2.4))
            alpha = 0
        else:
            kw["near_singular"] = float(10 ** rng.uniform(-2.4, -0.5))
            alpha = int(rng.choice([0, alpha]))
    elif kind == "weak_alpha0":
        kw = dict(user_db=[0.0] * 8, paths=kw["paths"])
        kw["user_db"][int(rng.integers(0, 8))] = -20.0
        alpha = 0
    elif kind == "masked":
        mask = int(rng.choice([0x7F, 0x01, 0x00, 0x80, int(rng.integers(0, 256))]))
        if mask == 0x7F:
            kw["user_db"] = [0, 0, 0, 0, -20, -20, -20, 0]
    ch = CH.Channel(rng, 64, level=float(rng.uniform(100.0, 500.0)), **kw)
    return ch, mask, alpha


def vectors(count, seed):
    rng = np.random.default_rng(seed)
    ins, outs = [], []
    while len(ins) < count:
        channel = len(ins) // PER_CHANNEL
        kind = KINDS[channel % len(KINDS)]
        ch, mask, alpha = draw(rng, kind, channel // len(KINDS))
        h_re, h_im = A.layout(ch.h_re, ch.h_im)
        pick = np.sort(rng.choice(64, PER_CHANNEL, replace=False))
        g = A.gram(h_re[pick], h_im[pick], mask, alpha)
        inv = A.inverse(g["cd"], g["co_re"], g["co_im"], g["s"], mask)
        d, o_re, o_im = A.am_packed(inv["am_re"], inv["am_im"])
        for k in range(PER_CHANNEL):
            if len(ins) == count:
                break
            co = [v for pair in zip(g["co_re"][k], g["co_im"][k]) for v in pair]
            ins.append([mask, int(g["s"][k])] + [int(v) for v in g["cd"][k]] + [int(v) for v in co])
            am = [v for pair in zip(o_re[k], o_im[k]) for v in pair]
            clamp = sum(1 << u for u in range(8) if inv["clamp"][k, u])
            outs.append([int(v) for v in d[k]] + [int(v) for v in am] + [int(inv["ea"][k]), clamp])
    return ins, outs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    ins, outs = vectors(args.count, args.seed)
    os.makedirs(args.out, exist_ok=True)
    for name, rows in (("inv_in.txt", ins), ("inv_out.txt", outs)):
        with open(os.path.join(args.out, name), "w") as f:
            for row in rows:
                f.write(" ".join(str(v) for v in row) + "\n")


if __name__ == "__main__":
    main()
