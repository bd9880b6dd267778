#!/usr/bin/env python3
"""Vectors of the power unit testbench from the precoder model."""

import argparse
import os

import numpy as np

from pcmodel import arith
from pcmodel import channel
from pcmodel import fmt as F

# Slot kinds of the testbench
LOADED = 0
ERASED = 1
SKIPPED = 2

AM_W = 18
H_W = 12
EA_W = 7
ACC_W = 56


def field(value, width):
    return int(value) & ((1 << width) - 1)


def a_word(am_re, am_im, ea):
    """A buffer word of one subcarrier: diagonals, off-diagonals, ea."""
    word = 0
    for u in range(F.NUSR):
        word |= field(am_re[u, u], AM_W) << (AM_W * u)
    for o, (u, v) in enumerate(arith.OFF_PAIRS):
        base = 8 * AM_W + 2 * AM_W * o
        word |= field(am_re[u, v], AM_W) << base
        word |= field(am_im[u, v], AM_W) << (base + AM_W)
    word |= field(ea, EA_W) << (8 * AM_W + 28 * 2 * AM_W)
    return word


def h_row(h_re, h_im, g):
    """Row (k, g) of the H plane: bank j holds antenna 8g + j, user u at 24u."""
    word = 0
    for j in range(8):
        a = 8 * g + j
        for u in range(F.NUSR):
            base = 192 * j + 24 * u
            word |= field(h_re[a, u], H_W) << base
            word |= field(h_im[a, u], H_W) << (base + H_W)
    return word


def make_slot(rng, ncode, spread_db=0.0, user_db=None, mask=0xFF, snr_db=30.0, zero=False, tie=None,
              limits_top=1024, stepdown=False):
    desc = F.Desc(ncode=ncode, blocks=1, mask=mask, alpha=channel.alpha_for(snr_db))
    chan = channel.Channel(rng, desc.n, spread_db=spread_db, user_db=user_db)
    h_re, h_im = chan.h_re.copy(), chan.h_im.copy()
    for u in range(F.NUSR):
        if not (mask >> u) & 1:
            h_re[:, u, :] = 0
            h_im[:, u, :] = 0
    if zero:
        h_re[:] = 0
        h_im[:] = 0
    limits = channel.limits_for(rng, spread_db=3.0, top=limits_top)
    if tie is not None:
        # two antennas with the same channel and limit, both the most loaded
        lo, hi = tie
        h_re[hi] = h_re[lo]
        h_im[hi] = h_im[lo]
        limits[lo] = limits[hi] = max(1, min(limits) // 4)
    slot = arith.Slot(desc, h_re, h_im, limits)
    if stepdown:
        # one limit redrawn until the first beta fails its check, which is rare
        for _ in range(200000):
            trial = list(limits)
            trial[int(rng.integers(F.NANT))] = int(rng.integers(1, 1 << 16))
            beta = arith.beta_step(slot.acc, slot.r, trial, desc.nlog)
            if beta["steps"] > 0:
                limits = trial
                slot.limits = trial
                slot.beta = beta
                break
        else:
            raise SystemExit("no slot with a step-down found")
    return desc, slot, limits


class Synthetic:
    """A slot whose A words are drawn at random over the whole 18-bit range,
    so that the sat of w18 acts; the power pass and beta come from the
    model's step functions."""

    def __init__(self, rng, ncode):
        n = F.SIZES[ncode]
        self.desc = F.Desc(ncode=ncode)
        h_re = rng.integers(-2048, 2048, (n, F.NANT, F.NUSR))
        h_im = rng.integers(-2048, 2048, (n, F.NANT, F.NUSR))
        up_re = rng.integers(-(1 << 17), 1 << 17, (n, F.NUSR, F.NUSR))
        up_im = rng.integers(-(1 << 17), 1 << 17, (n, F.NUSR, F.NUSR))
        am_re = np.triu(up_re, 1)
        am_im = np.triu(up_im, 1)
        am_re = am_re + np.transpose(am_re, (0, 2, 1))
        am_im = am_im - np.transpose(am_im, (0, 2, 1))
        for u in range(F.NUSR):
            am_re[:, u, u] = rng.integers(0, 1 << 17, n)
        ea = rng.integers(-15, 50, n)
        self.h_re, self.h_im = h_re, h_im
        self.inv = dict(am_re=am_re, am_im=am_im, ea=ea)
        self.limits = [int(x) for x in rng.integers(1, 1 << 16, F.NANT)]
        self.pw, self.t = arith.row_powers(h_re, h_im, am_re, am_im, ea)
        self.acc, self.r = arith.accumulate(self.pw, self.t)
        self.beta = arith.beta_step(self.acc, self.r, self.limits, self.desc.nlog)

    def power_bound_holds(self):
        return all(arith.beta_passes(self.beta["bm"], self.beta["be"], self.acc[a], self.limits[a], self.r,
                                     self.desc.nlog) for a in range(F.NANT))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", default="mixed", choices=["mixed", "long"])
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    plan = []
    if args.scenario == "mixed":
        plan.append(dict(kind=LOADED, ncode=0))
        plan.append(dict(kind=LOADED, ncode=0, mask=0x7F, user_db=[0, 0, 0, 0, -20, -20, -20, 0]))
        plan.append(dict(kind=ERASED, ncode=0, sent=5))
        plan.append(dict(kind=SKIPPED, ncode=0))
        plan.append(dict(kind=LOADED, ncode=1, spread_db=20.0))
        plan.append(dict(kind=LOADED, ncode=0, zero=True))
        plan.append(dict(kind=SKIPPED, ncode=0))
        plan.append(dict(kind=LOADED, ncode=0, tie=(3, 13)))
        plan.append(dict(kind=LOADED, ncode=0, tie=(2, 10)))
        plan.append(dict(kind=LOADED, ncode=0, synthetic=True))
        plan.append(dict(kind=ERASED, ncode=0, sent=0))
        plan.append(dict(kind=LOADED, ncode=0, snr_db=0.0, limits_top=60000))
        plan.append(dict(kind=LOADED, ncode=0, snr_db=30.0, limits_top=3))
        plan.append(dict(kind=LOADED, ncode=0, stepdown=True))
    else:
        plan.append(dict(kind=LOADED, ncode=2))
        plan.append(dict(kind=LOADED, ncode=2, spread_db=20.0))

    slots, rows, words, lims, expect, accs = [], [], [], [], [], []
    pair = 0
    tag = 0
    steps = []
    for entry in plan:
        kind = entry.pop("kind")
        sent = entry.pop("sent", None)
        ncode = entry["ncode"]
        n = F.SIZES[ncode]
        if kind == SKIPPED:
            nsub = 0
            limits = [0xFFFF] * 64
            exp = 0
            acc = [0] * 64
            r = 0
        else:
            if entry.pop("synthetic", False):
                slot = Synthetic(rng, ncode)
                limits = slot.limits
            else:
                desc, slot, limits = make_slot(rng, **entry)
            nsub = n if kind == LOADED else sent
            for k in range(nsub):
                words.append(a_word(slot.inv["am_re"][k], slot.inv["am_im"][k], slot.inv["ea"][k]))
                for g in range(8):
                    rows.append(h_row(slot.h_re[k], slot.h_im[k], g))
            beta = slot.beta
            if kind == LOADED:
                assert slot.power_bound_holds()
                exp = field(beta["bm"], 16) | (field(beta["be"], 8) << 16) | (beta["c"] << 24) | \
                    (beta["steps"] << 32)
                acc = slot.acc
                r = slot.r
                steps.append(beta["steps"])
            else:
                exp = 0
                acc = [0] * 64
                r = 0
        slots.append(kind | (ncode << 2) | (pair << 4) | (tag << 5) | (nsub << 9) | (field(r, 8) << 20))
        lims += limits
        expect.append(exp)
        accs += acc
        tag = (tag + 1) % 16
        if kind != SKIPPED:
            pair ^= 1

    def write(name, values, digits):
        with open(os.path.join(args.out, name), "w") as handle:
            for v in values:
                handle.write(f"{v:0{digits}x}\n")

    write("slots.hex", slots, 8)
    write("rows.hex", rows, 384)
    write("awords.hex", words, 290)
    write("limits.hex", lims, 4)
    write("expect.hex", expect, 10)
    write("acc.hex", accs, 14)
    with open(os.path.join(args.out, "count.txt"), "w") as handle:
        handle.write(f"{len(slots)} {len(rows)} {len(words)}\n")
    print(f"{len(slots)} slots, {len(words)} subcarriers, step-downs {steps}")


if __name__ == "__main__":
    main()
