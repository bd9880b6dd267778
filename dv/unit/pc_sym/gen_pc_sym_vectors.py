#!/usr/bin/env python3
"""Slots, symbol packets and expected antenna beats for the symbols and antennas testbench."""

import argparse
import os
import random

import numpy as np

from pcmodel import arith as A
from pcmodel import channel as CH
from pcmodel import fmt as F

AM_W = 18
EA_W = 7
TAGS = 16


def hexw(value, bits):
    return format(value & ((1 << bits) - 1), "0{}x".format((bits + 3) // 4))


def a_words(am_re, am_im, ea):
    """A buffer words: diagonals at 18u, off-diagonal o at 144 + 36o (I low), ea at 1152."""
    diag, off_re, off_im = A.am_packed(am_re, am_im)
    mask = (1 << AM_W) - 1
    words = []
    for k in range(diag.shape[0]):
        w = 0
        for u in range(F.NUSR):
            w |= (int(diag[k, u]) & mask) << (AM_W * u)
        for o in range(F.NOFF):
            part = (int(off_re[k, o]) & mask) | ((int(off_im[k, o]) & mask) << AM_W)
            w |= part << (8 * AM_W + 2 * AM_W * o)
        w |= (int(ea[k]) & ((1 << EA_W) - 1)) << (8 * AM_W + 2 * AM_W * F.NOFF)
        words.append(w)
    return words


def h_rows(h_re, h_im):
    """H plane rows (k, g) from h [K, 64, 8]: bank j = antenna 8g + j, user u at 24u (I low)."""
    count = h_re.shape[0]
    rows = []
    for k in range(count):
        for g in range(F.NGRP):
            w = 0
            for j in range(F.NLANE):
                a = 8 * g + j
                for u in range(F.NUSR):
                    part = (int(h_re[k, a, u]) & 0xFFF) | ((int(h_im[k, a, u]) & 0xFFF) << 12)
                    w |= part << (192 * j + 24 * u)
            rows.append(w)
    return rows


class SlotCase:
    """One slot as the loader and the power unit would hand it over."""

    def __init__(self, rng, index, ncode, blocks, mask, erased, kind, delay):
        self.tag = index % TAGS
        self.pair = index % 2
        self.ncode = ncode
        self.n = F.SIZES[ncode]
        self.blocks = blocks
        self.mask = mask
        self.erased = erased
        self.delay = int(rng.integers(0, 300)) if delay is None else delay
        if erased:
            self.bm, self.be = 0, 0
            return
        if kind == "stress":
            # Full-range Am, channel and beta, for rounding, clamps of F and saturation
            k = self.n
            am_re = rng.integers(-(1 << 17), 1 << 17, (k, F.NUSR, F.NUSR))
            am_im = rng.integers(-(1 << 17), 1 << 17, (k, F.NUSR, F.NUSR))
            for u in range(F.NUSR):
                am_re[:, u, u] = rng.integers(0, 1 << 17, k)
                am_im[:, u, u] = 0
                for v in range(u + 1, F.NUSR):
                    am_re[:, v, u] = am_re[:, u, v]
                    am_im[:, v, u] = -am_im[:, u, v]
            act = np.array(F.active(mask))
            keep = act[:, None] & act[None, :]
            self.am_re = np.where(keep[None], am_re, 0).astype(np.int64)
            self.am_im = np.where(keep[None], am_im, 0).astype(np.int64)
            self.ea = rng.integers(-15, 50, k).astype(np.int64)
            self.h_re = rng.integers(-2048, 2048, (k, F.NANT, F.NUSR)).astype(np.int64)
            self.h_im = rng.integers(-2048, 2048, (k, F.NANT, F.NUSR)).astype(np.int64)
            self.bm = int(rng.integers(1 << 15, 1 << 16))
            self.be = int(rng.integers(-60, 20))
        else:
            desc = F.Desc(ncode=ncode, blocks=blocks, mask=mask, alpha=CH.alpha_for(20.0))
            ch = CH.Channel(rng, self.n, spread_db=float(rng.choice([0.0, 20.0])))
            slot = A.Slot(desc, ch.h_re, ch.h_im, CH.limits_for(rng))
            self.am_re = slot.inv["am_re"]
            self.am_im = slot.inv["am_im"]
            self.ea = slot.inv["ea"]
            self.h_re, self.h_im = slot.h_re, slot.h_im
            self.bm, self.be = slot.bm, slot.be
            if kind == "hot":
                # beta raised by 2^3 so that some outputs saturate
                self.be += 3

    def block_beats(self, s_re, s_im, bad):
        """Expected output beats (last, erased, data) of one block from its N symbols."""
        n = self.n
        if self.erased:
            return [(i == 8 * n - 1, True, 0) for i in range(8 * n)], 0
        sym = A.symbols(self.am_re, self.am_im, self.ea, self.bm, self.be, s_re, s_im, self.mask)
        x_re, x_im, sat = A.antennas(self.h_re, self.h_im, sym["u18_re"], sym["u18_im"], sym["shift"])
        words = F.antenna_beats(x_re, x_im)
        return [(i == 8 * n - 1, bad and i == 8 * n - 1, w) for i, w in enumerate(words)], sat


class Scenario:
    def __init__(self, seed, kind):
        self.rng = np.random.default_rng(seed)
        self.py = random.Random(seed)
        self.kind = kind
        self.slots = []
        self.packets = []

    def add_slot(self, ncode, blocks, mask=0xFF, erased=False, kind="model", delay=None):
        s = SlotCase(self.rng, len(self.slots), ncode, blocks, mask, erased, kind, delay)
        self.slots.append(s)
        return s

    def symbols(self, n):
        if self.py.random() < 0.2:
            re = self.rng.integers(-(1 << 15), 1 << 15, (n, F.NUSR))
            im = self.rng.integers(-(1 << 15), 1 << 15, (n, F.NUSR))
            return re, im
        return CH.qam(self.rng, (n, F.NUSR), order=int(self.py.choice([4, 16, 64, 256])))

    def packet(self, tag, block, length, gap):
        """A packet of `length` beats; random symbols, TLAST on its last beat."""
        re, im = self.symbols(length)
        words = F.symbol_beats(re, im)
        self.packets.append(dict(tag=tag % TAGS, block=block, re=re, im=im, words=words, gap=gap))


def expected(sc, beats_too=True):
    """The symbol-stream rules: expected antenna beats, releases, event totals and the final state."""
    out = []
    releases = []
    errs = 0
    skips = 0
    sats = 0
    blocks_done = 0
    latency_blocks = []
    cur = 0
    nxt = 0
    taken = set()

    def take(j):
        if j not in taken:
            taken.add(j)
            if sc.slots[j].erased:
                releases.append((sc.slots[j].pair, len(out)))

    def end(j):
        if not sc.slots[j].erased:
            releases.append((sc.slots[j].pair, len(out)))

    for p_index, p in enumerate(sc.packets):
        diff = (p["tag"] - sc.slots[cur].tag) % TAGS if cur < len(sc.slots) else None
        if diff is None:
            raise ValueError("packet after the last slot")
        if diff >= 8:
            errs += 1
            continue
        if diff > 0:
            errs += 1
            for _ in range(diff):
                take(cur)
                skips += sc.slots[cur].blocks - nxt
                end(cur)
                cur += 1
                nxt = 0
        s = sc.slots[cur]
        take(cur)
        b = p["block"]
        if not (b == nxt or nxt < b < s.blocks):
            errs += 1
            continue
        if b > nxt:
            errs += 1
            skips += b - nxt
        length = len(p["words"])
        bad = length != s.n
        errs += 1 if bad else 0
        re = np.zeros((s.n, F.NUSR), dtype=np.int64)
        im = np.zeros((s.n, F.NUSR), dtype=np.int64)
        m = min(length, s.n)
        re[:m] = p["re"][:m]
        im[:m] = p["im"][:m]
        beats, sat = s.block_beats(re, im, bad) if beats_too else ([], 0)
        tuser = (s.tag << 4) | b
        for last, erased, w in beats:
            out.append((last, (int(erased) << 8) | tuser, w))
        sats += sat
        blocks_done += 1
        latency_blocks.append(p_index)
        nxt = b + 1
        if nxt == s.blocks:
            end(cur)
            cur += 1
            nxt = 0
            if cur < len(sc.slots):
                take(cur)
    return out, releases, (errs, skips, sats, blocks_done), (cur, nxt)


def random_packets(sc, count):
    """Random tags, indices and lengths around the expected block, then the
    blocks that complete every slot, so that every slot ends."""
    py = sc.py
    for _ in range(count):
        sc.add_slot(py.choice([0, 0, 1]), py.randint(1, 4), mask=py.choice([0xFF, 0xFF, 0x7F, 0x96, 0x00]),
                    erased=py.random() < 0.25, kind=py.choice(["model", "stress", "hot"]))
    for _ in range(6 * count):
        _, _, _, (cur, nxt) = expected(sc, beats_too=False)
        if cur >= count:
            break
        s = sc.slots[cur]
        r = py.random()
        gap = py.choice([0, 0, 0, 1, 3, 20])
        length = s.n
        if py.random() < 0.15:
            length = py.choice([1, 2, s.n - 1, s.n + 1, s.n + 5, s.n // 2])
        if r < 0.1 and cur + 1 < count:
            ahead = py.randint(1, min(3, count - 1 - cur))
            tag = sc.slots[cur + ahead].tag
            block = py.choice([0, 0, 1])
        elif r < 0.2:
            tag = s.tag - py.randint(1, 8)
            block = py.randint(0, 3)
        elif r < 0.3:
            tag = s.tag
            block = py.randint(0, 15)
        else:
            tag = s.tag
            block = nxt
        sc.packet(tag, block, length, gap)
    while True:
        _, _, _, (cur, nxt) = expected(sc, beats_too=False)
        if cur >= count:
            break
        sc.packet(sc.slots[cur].tag, nxt, sc.slots[cur].n, py.choice([0, 2]))


def build(kind, seed):
    sc = Scenario(seed, kind)
    py = sc.py
    if kind == "line":
        # Line rate, every block good, six-block slots at each N
        for ncode in (0, 1, 2, 0):
            s = sc.add_slot(ncode, 6, mask=0xFF, kind=py.choice(["model", "model", "hot"]), delay=0)
            for b in range(6):
                n = s.n
                period = (n + n // 8) * 15.625
                # one beat every 17 cycles, a little above the line rate
                sc.packet(s.tag, b, n, int(period / n) - 1)
    elif kind == "burst":
        # Beats back to back: the symbols unit and the sink set the pace
        for i in range(5):
            ncode = py.choice([0, 0, 1])
            blocks = py.randint(1, 3)
            mask = py.choice([0xFF, 0x7F, 0x5A, 0x01])
            s = sc.add_slot(ncode, blocks, mask=mask, kind=py.choice(["model", "stress", "hot"]))
            for b in range(blocks):
                sc.packet(s.tag, b, s.n, 0)
    elif kind == "random":
        random_packets(sc, 8)
    else:
        # Framing errors and erased slots
        s0 = sc.add_slot(0, 3, kind="stress")
        sc.packet(s0.tag, 0, s0.n, 0)
        sc.packet(s0.tag - 1, 0, 5, 0)          # tag behind
        sc.packet(s0.tag, 0, 4, 0)              # block behind
        sc.packet(s0.tag, 2, s0.n - 10, 1)      # block ahead, short
        s1 = sc.add_slot(0, 4, erased=True)
        sc.packet(s1.tag, 0, s1.n, 0)
        sc.packet(s1.tag, 1, s1.n + 3, 0)       # long
        s2 = sc.add_slot(1, 3, mask=0x7F)
        s3 = sc.add_slot(0, 2, erased=True)
        s4 = sc.add_slot(0, 5, mask=0x3C, kind="hot")
        sc.packet(s2.tag, 0, s2.n, 2)           # ends s1 early by tag ahead first
        sc.packet(s2.tag, 7, 3, 0)              # index at or past the count
        sc.packet(s4.tag, 1, s4.n, 0)           # tag ahead over s2, s3, then block ahead
        sc.packet(s4.tag, 2, 1, 0)              # one beat
        sc.packet(s4.tag, 4, s4.n, 0)
        s5 = sc.add_slot(0, 2, kind="stress")
        sc.packet(s5.tag, 0, s5.n, 3)
        sc.packet(s5.tag, 1, s5.n, 0)
        s6 = sc.add_slot(0, 1, erased=True)
        s7 = sc.add_slot(0, 1, mask=0x00)
        sc.packet(s6.tag, 0, 2, 0)              # short block of an erased slot
        sc.packet(s7.tag, 0, s7.n, 0)
    return sc


def write(sc, out_dir):
    os.makedirs(out_dir, exist_ok=True)
    beats, releases, totals, _ = expected(sc)
    with open(os.path.join(out_dir, "slots.txt"), "w") as f:
        for j, s in enumerate(sc.slots):
            f.write("{} {} {} {} {} {} {} {} {}\n".format(int(s.erased), s.pair, s.mask, s.blocks, s.ncode, s.tag,
                                                         s.bm, s.be & 0xFF, s.delay))
            if not s.erased:
                with open(os.path.join(out_dir, "a_{}.hex".format(j)), "w") as g:
                    for w in a_words(s.am_re, s.am_im, s.ea):
                        g.write(hexw(w, 1159) + "\n")
                with open(os.path.join(out_dir, "h_{}.hex".format(j)), "w") as g:
                    for w in h_rows(s.h_re, s.h_im):
                        g.write(hexw(w, 1536) + "\n")
    with open(os.path.join(out_dir, "stream.txt"), "w") as f:
        for p in sc.packets:
            tuser = (p["tag"] << 4) | p["block"]
            for i, w in enumerate(p["words"]):
                f.write("{} {} {:02x} {}\n".format(p["gap"], int(i == len(p["words"]) - 1), tuser, hexw(w, 256)))
    with open(os.path.join(out_dir, "expected.txt"), "w") as f:
        for last, tuser, w in beats:
            f.write("{} {:03x} {}\n".format(int(last), tuser, hexw(w, 256)))
    with open(os.path.join(out_dir, "releases.txt"), "w") as f:
        for pair, cum in releases:
            f.write("{} {}\n".format(pair, cum))
    with open(os.path.join(out_dir, "totals.txt"), "w") as f:
        f.write("{} {} {} {} {}\n".format(*totals, len(sc.slots)))


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--out", required=True)
    ap.add_argument("--scenario", choices=["line", "burst", "errors", "random"], required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    write(build(args.scenario, args.seed), args.out)


if __name__ == "__main__":
    main()
