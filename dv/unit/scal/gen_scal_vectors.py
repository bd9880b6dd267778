#!/usr/bin/env python3
"""Scalar unit-test vectors: context allocations, rho values and solver sums
for the four handles, with the expected Lu, Gm, IG and B from the model."""

import argparse
import os

import numpy as np

from bzmodel import arith

NUSR = arith.NUSR
NCTX = 4
TSUM_W = 26
EV_ALLOC = 0
EV_RHO = 1
EV_SUM = 2

# One event a line, low field first. data holds T (8 x 26) or rho (8 x 16),
# exp_a holds IG or Lu (8 x 25), exp_b holds B and exp_gm holds Gm.
EV_FIELDS = [("gap", 8), ("kind", 2), ("hdl", 2), ("ncode", 2), ("noise", 16), ("mod", 2 * NUSR),
             ("data", NUSR * TSUM_W), ("exp_a", NUSR * 25), ("exp_b", NUSR * 25), ("exp_gm", NUSR * 18)]

# Shortest distances between events, in cycles: sums from sums, rho from rho,
# and any event of a handle from the last one of the same handle
SUM_GAP = 10
RHO_GAP = 20
HDL_GAP = 24
ALLOC_GAP = 1


def pack(values):
    word = 0
    pos = 0
    for name, width in EV_FIELDS:
        val = values.get(name, 0)
        assert 0 <= val < (1 << width), (name, val)
        word |= val << pos
        pos += width
    return word, pos


def f18(value):
    m, e = value
    return m | ((e & 0xFF) << 17)


def draw_sum(rng, ncode):
    nlog = 6 + ncode
    pick = rng.integers(0, 6)
    if pick == 0:
        return 0
    if pick == 1:
        return int(rng.integers(0, 1 << nlog))
    if pick == 2:
        return int(rng.integers(0, 1 << (17 + nlog)))
    if pick == 3:
        # near the floor of Gm at 128
        knee = ((1 << 17) - arith.GAMMA_MIN) << nlog
        return int(min((1 << TSUM_W) - 1, max(0, knee + rng.integers(-(1 << (nlog + 2)), 1 << (nlog + 2)))))
    if pick == 4:
        return int(rng.integers(0, 1 << TSUM_W))
    return int(rng.integers(1 << (15 + nlog), 1 << (17 + nlog)))


def draw_rho(rng):
    pick = rng.integers(0, 5)
    if pick == 0:
        return 0
    if pick == 1:
        return int(rng.integers(65500, 65536))
    return int(rng.integers(0, 65536))


class Run:
    def __init__(self, rng):
        self.rng = rng
        self.events = []
        self.cycle = 0
        self.last_sum = -SUM_GAP
        self.last_rho = -RHO_GAP
        self.last_alloc = -ALLOC_GAP
        self.last_hdl = [-HDL_GAP] * NCTX
        self.live = [False] * NCTX
        self.ncode = [0] * NCTX
        self.noise = [0] * NCTX
        self.mod = [[0] * NUSR for _ in range(NCTX)]
        self.rho = [[0] * NUSR for _ in range(NCTX)]
        self.counts = {EV_ALLOC: 0, EV_RHO: 0, EV_SUM: 0}

    def add(self, kind, hdl, gap):
        """Schedule an event gap cycles after the last one, later if a spacing
        rule asks for it."""
        rng = self.rng
        when = self.cycle + gap
        when = max(when, self.last_hdl[hdl] + HDL_GAP)
        if kind == EV_SUM:
            when = max(when, self.last_sum + SUM_GAP)
        if kind == EV_RHO:
            when = max(when, self.last_rho + RHO_GAP)
        if kind == EV_ALLOC:
            when = max(when, self.last_alloc + ALLOC_GAP)
        ev = dict(kind=kind, hdl=hdl, gap=when - self.cycle)
        if kind == EV_ALLOC:
            self.live[hdl] = True
            self.ncode[hdl] = int(rng.integers(0, 3))
            self.noise[hdl] = int(rng.choice([1, 65535, int(rng.integers(1, 65536))]))
            self.mod[hdl] = [int(rng.integers(0, 4)) for _ in range(NUSR)]
            self.rho[hdl] = [0] * NUSR
            self.last_alloc = when
            ev.update(ncode=self.ncode[hdl], noise=self.noise[hdl],
                      mod=sum(self.mod[hdl][u] << (2 * u) for u in range(NUSR)))
        elif kind == EV_RHO:
            rho = [draw_rho(rng) for _ in range(NUSR)]
            self.rho[hdl] = rho
            lu = [arith.loading(self.noise[hdl], rho[u], False) for u in range(NUSR)]
            ev.update(data=sum(rho[u] << (16 * u) for u in range(NUSR)),
                      exp_a=sum(lu[u] << (25 * u) for u in range(NUSR)))
            self.last_rho = when
        else:
            ncode = self.ncode[hdl]
            tsum = [draw_sum(rng, ncode) for _ in range(NUSR)]
            gm = [arith.gamma_from_sum(tsum[u], 6 + ncode) for u in range(NUSR)]
            ig = [arith.ig_from_gamma(gm[u], ncode) for u in range(NUSR)]
            b = [arith.b_from(gm[u], self.rho[hdl][u], self.mod[hdl][u]) for u in range(NUSR)]
            ev.update(ncode=ncode, data=sum(tsum[u] << (TSUM_W * u) for u in range(NUSR)),
                      exp_a=sum(f18(ig[u]) << (25 * u) for u in range(NUSR)),
                      exp_b=sum(f18(b[u]) << (25 * u) for u in range(NUSR)),
                      exp_gm=sum(gm[u] << (18 * u) for u in range(NUSR)))
            self.last_sum = when
        assert ev["gap"] < 256
        self.last_hdl[hdl] = when
        self.cycle = when
        self.events.append(ev)
        self.counts[kind] += 1

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "scal_ev.hex"), "w") as handle:
            for ev in self.events:
                word, width = pack(ev)
                handle.write(f"{word:0{(width + 3) // 4}x}\n")
        with open(os.path.join(out, "scal_count.txt"), "w") as handle:
            handle.write(f"{len(self.events)}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=3000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    run = Run(rng)
    for hdl in range(NCTX):
        run.add(EV_ALLOC, hdl, 1)
    while len(run.events) < args.events:
        hdl = int(rng.integers(0, NCTX))
        kind = int(rng.choice([EV_ALLOC, EV_RHO, EV_RHO, EV_SUM, EV_SUM, EV_SUM]))
        # Mostly close together, so that rho and the sums of other handles
        # meet the reciprocals in the same few cycles
        gap = int(rng.choice([0, 0, 1, 1, 2, 3, 5, 12, 40]))
        run.add(kind, hdl, gap)
    run.write(args.out)
    print(f"  {run.counts[EV_ALLOC]} allocations, {run.counts[EV_RHO]} rho, {run.counts[EV_SUM]} sums "
          f"over {run.cycle} cycles")


if __name__ == "__main__":
    main()
