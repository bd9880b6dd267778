#!/usr/bin/env python3
"""Append edge-case vectors to the inverse unit's model vectors.

The cases reach what random channels seldom do: users 40 to 70 dB down, so
the equilibration takes its cap q = 7 and pivots fall to the floor, users
that are copies of one another, all-zero channels of active users, and the
full-scale channel. Inputs come from the model's Gram step and expected
values from its inverse, in the format of gen_inv.py.
"""

import argparse
import os

import numpy as np

from pcmodel import arith as A

NUSR = 8
NANT = 64


def draw(rng):
    kind = rng.integers(0, 5)
    gain_db = np.zeros(NUSR)
    if kind == 0:
        gain_db[rng.choice(NUSR, rng.integers(1, 4), replace=False)] = -rng.uniform(40.0, 70.0)
    elif kind == 1:
        gain_db = -rng.uniform(0.0, 60.0, NUSR)
    level = rng.uniform(50.0, 700.0)
    amp = level * 10.0 ** (gain_db / 20.0)
    h_re = np.rint(rng.normal(0.0, 1.0, (NANT, NUSR)) * amp)
    h_im = np.rint(rng.normal(0.0, 1.0, (NANT, NUSR)) * amp)
    if kind == 2:
        src, dst = rng.choice(NUSR, 2, replace=False)
        h_re[:, dst] = h_re[:, src] + rng.integers(-1, 2, NANT)
        h_im[:, dst] = h_im[:, src] + rng.integers(-1, 2, NANT)
    elif kind == 3:
        h_re[:, rng.integers(0, NUSR)] = 0
        h_im[:, rng.integers(0, NUSR)] = 0
    elif kind == 4:
        h_re = np.where(rng.random((NANT, NUSR)) < 0.5, 2047, -2048)
        h_im = np.where(rng.random((NANT, NUSR)) < 0.5, 2047, -2048)
    h_re = np.clip(h_re, -2048, 2047).astype(np.int64)
    h_im = np.clip(h_im, -2048, 2047).astype(np.int64)
    mask = int(rng.choice([0xFF, 0xFF, 0x7F, 0x3C, int(rng.integers(1, 256))]))
    alpha = int(rng.choice([0, 0, 1, 4000, int(rng.integers(0, 1 << 24))]))
    return h_re, h_im, mask, alpha


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 1000)
    with open(os.path.join(args.out, "inv_in.txt"), "a") as fin, \
            open(os.path.join(args.out, "inv_out.txt"), "a") as fout:
        for _ in range(args.count):
            h_re, h_im, mask, alpha = draw(rng)
            g = A.gram(h_re[None], h_im[None], mask, alpha)
            inv = A.inverse(g["cd"], g["co_re"], g["co_im"], g["s"], mask)
            d, o_re, o_im = A.am_packed(inv["am_re"], inv["am_im"])
            co = [int(v) for pair in zip(g["co_re"][0], g["co_im"][0]) for v in pair]
            row = [mask, int(g["s"][0])] + [int(v) for v in g["cd"][0]] + co
            fin.write(" ".join(str(v) for v in row) + "\n")
            am = [int(v) for pair in zip(o_re[0], o_im[0]) for v in pair]
            clamp = sum(1 << u for u in range(NUSR) if inv["clamp"][0, u])
            row = [int(v) for v in d[0]] + am + [int(inv["ea"][0]), clamp]
            fout.write(" ".join(str(v) for v in row) + "\n")


if __name__ == "__main__":
    main()
