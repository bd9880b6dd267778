#!/usr/bin/env python3
"""Vectors for the precoder loader's unit testbench.

A scenario is a list of slots and channel packets. Regularized Gram words come
from the precoder model, and the framing outcome of every packet (tokens,
records and channel errors) follows the tag and length rules of the interface
specification.
"""

import argparse
import os

import numpy as np

from pcmodel import arith
from pcmodel import fmt

NCODES = {64: 0, 128: 1, 256: 2}
TAGS = 16


def c_word(gram, k):
    """Gram word of subcarrier k: cd[u] at 17u, co[o] at 136 + 36o (I low), s at 1144."""
    word = 0
    for u in range(fmt.NUSR):
        word |= int(gram["cd"][k, u]) << (17 * u)
    for o in range(fmt.NOFF):
        word |= (int(gram["co_re"][k, o]) & 0x3FFFF) << (136 + 36 * o)
        word |= (int(gram["co_im"][k, o]) & 0x3FFFF) << (136 + 36 * o + 18)
    word |= int(gram["s"][k]) << 1144
    return word


def channel(rng, n, style):
    """h [64 antennas, 8 users, N] of one slot."""
    shape = (fmt.NANT, fmt.NUSR, n)
    if style == "full":
        return np.full(shape, -2048), np.full(shape, -2048)
    if style == "edge":
        pick = rng.integers(0, 2, size=shape)
        return np.where(pick, 2047, -2048), np.where(rng.integers(0, 2, size=shape), 2047, -2048)
    # Users at different levels, so that the exponent and the active
    # maximum depend on the mask
    level = rng.choice([1, 4, 40, 300, 1200, 2047], size=fmt.NUSR)
    re = np.clip(np.rint(rng.normal(size=shape) * level[None, :, None]), -2048, 2047)
    im = np.clip(np.rint(rng.normal(size=shape) * level[None, :, None]), -2048, 2047)
    return re.astype(np.int64), im.astype(np.int64)


class Writer:

    def __init__(self):
        self.descs = []
        self.packets = []
        self.tokens = []
        self.words = []
        self.records = []
        self.errors = 0
        self.tag = 0

    def desc(self, n, blocks, mask, alpha):
        self.descs.append((NCODES[n], blocks, mask, alpha))
        return len(self.descs) - 1

    def packet(self, tag, beats, last_at):
        """beats: list of 256-bit words; TLAST on the beat index last_at."""
        lines = []
        for index, beat in enumerate(beats):
            lines.append((tag, 1 if index == last_at else 0, beat))
        self.packets.append(lines)
        return len(self.packets) - 1

    def token(self, abort, last, first, ncode, tag, k, mask):
        self.tokens.append((abort, last, first, ncode, tag, k, mask))

    def record(self, erased, mask, blocks, ncode, tag, kind, pkt):
        self.records.append((erased, mask, blocks, ncode, tag, kind, pkt))


def slot_beats(rng, n, style):
    h_re, h_im = channel(rng, n, style)
    return h_re, h_im, fmt.channel_beats(h_re, h_im)


def gram_of(h_re, h_im, mask, alpha):
    k_re, k_im = arith.layout(h_re, h_im)
    return arith.gram(k_re, k_im, mask, alpha)


def add_loaded(w, rng, n, style="random", mask=None, alpha=None):
    if mask is None:
        mask = int(rng.integers(0, 256)) if rng.random() < 0.6 else 0xFF
    if alpha is None:
        alpha = int(rng.choice([0, 1, int(rng.integers(0, 1 << 24)), (1 << 24) - 1]))
    blocks = int(rng.integers(1, 15))
    h_re, h_im, beats = slot_beats(rng, n, style)
    g = gram_of(h_re, h_im, mask, alpha)
    w.desc(n, blocks, mask, alpha)
    pkt = w.packet(w.tag, beats, len(beats) - 1)
    for k in range(n):
        w.token(0, 1 if k == n - 1 else 0, 1 if k == 0 else 0, NCODES[n], w.tag, k, mask)
        w.words.append(c_word(g, k))
    w.record(0, mask, blocks, NCODES[n], w.tag, 0, pkt)
    w.tag = (w.tag + 1) % TAGS


def add_erased(w, rng, n, length, last_at):
    """A packet of the expected tag that erases its slot at beat min(length, 64N) - 1."""
    mask = int(rng.integers(0, 256))
    alpha = int(rng.integers(0, 1 << 24))
    blocks = int(rng.integers(1, 15))
    h_re, h_im, beats = slot_beats(rng, n, "random")
    extra = max(0, length - len(beats))
    beats = beats[:length] + [int(rng.integers(0, 1 << 62)) for _ in range(extra)]
    g = gram_of(h_re, h_im, mask, alpha)
    w.desc(n, blocks, mask, alpha)
    pkt = w.packet(w.tag, beats, last_at)
    erase_beat = min(last_at, 64 * n - 1)
    for k in range(n):
        if 64 * k + 63 < erase_beat:
            w.token(0, 0, 1 if k == 0 else 0, NCODES[n], w.tag, k, mask)
            w.words.append(c_word(g, k))
    w.token(1, 0, 0, NCODES[n], w.tag, erase_beat // 64, mask)
    w.record(1, mask, blocks, NCODES[n], w.tag, 1, pkt)
    w.errors += 1
    w.tag = (w.tag + 1) % TAGS


def add_skipped(w, rng, n):
    mask = int(rng.integers(0, 256))
    blocks = int(rng.integers(1, 15))
    w.desc(n, blocks, mask, int(rng.integers(0, 1 << 24)))
    w.token(1, 0, 1, NCODES[n], w.tag, 0, mask)
    w.record(1, mask, blocks, NCODES[n], w.tag, 2, -1)
    w.tag = (w.tag + 1) % TAGS


def add_behind(w, rng, back, length):
    tag = (w.tag - back) % TAGS
    beats = [int(rng.integers(0, 1 << 62)) for _ in range(length)]
    w.packet(tag, beats, length - 1)
    w.errors += 1


def add_ahead(w, rng, skip, n):
    """A packet ahead by skip that then loads its own slot."""
    sizes = [64] * skip
    for size in sizes:
        add_skipped(w, rng, size)
    w.errors += 1
    add_loaded(w, rng, n)


def add_ahead_erased(w, rng, skip):
    """A one-beat packet ahead by skip, which then erases its own slot."""
    for _ in range(skip):
        add_skipped(w, rng, 64)
    w.errors += 1
    add_erased(w, rng, 64, 1, 0)


def scenario(name, rng):
    w = Writer()
    if name == "basic":
        add_loaded(w, rng, 64, "full")
        add_loaded(w, rng, 64, "edge")
        for _ in range(4):
            add_loaded(w, rng, 64)
        # No active user, one active user, and the largest alpha on weak users
        add_loaded(w, rng, 64, mask=0x00)
        add_loaded(w, rng, 64, mask=0x20, alpha=0)
        add_loaded(w, rng, 64, mask=0x0F, alpha=(1 << 24) - 1)
        add_loaded(w, rng, 128)
        add_loaded(w, rng, 256)
    elif name == "errors":
        add_loaded(w, rng, 64)
        add_erased(w, rng, 64, 1, 0)
        add_erased(w, rng, 64, 700, 699)
        add_behind(w, rng, 1, 5)
        add_loaded(w, rng, 64)
        add_erased(w, rng, 64, 64 * 64 + 3, 64 * 64 + 2)
        add_ahead(w, rng, 2, 64)
        add_behind(w, rng, 8, 1)
        add_erased(w, rng, 64, 128, 127)
        add_erased(w, rng, 128, 64 * 64, 64 * 64 - 1)
        add_ahead(w, rng, 3, 64)
        add_ahead(w, rng, 1, 64)
        add_erased(w, rng, 64, 63, 62)
        add_loaded(w, rng, 64)
        add_behind(w, rng, 2, 3)
        add_ahead(w, rng, 1, 64)
        add_loaded(w, rng, 64)
        # Erases a few beats after a subcarrier's last beat, with its sums
        # still in the Gram engine, and on a subcarrier's last beat
        add_erased(w, rng, 64, 64 * 5 + 5, 64 * 5 + 4)
        add_erased(w, rng, 64, 64 * 4, 64 * 4 - 1)
        add_loaded(w, rng, 64)
        add_erased(w, rng, 128, 64 * 9 + 12, 64 * 9 + 11)
        add_loaded(w, rng, 64)
    elif name == "crowd":
        # Many slots ended at once behind a slow symbols unit
        for _ in range(5):
            add_ahead_erased(w, rng, 3)
        for _ in range(3):
            for _ in range(3):
                add_erased(w, rng, 64, 1, 0)
            add_ahead(w, rng, 3, 64)
            add_ahead(w, rng, 3, 64)
            add_behind(w, rng, 2, 2)
            add_erased(w, rng, 64, 130, 129)
    elif name == "random":
        for _ in range(24):
            pick = rng.random()
            if pick < 0.45:
                add_loaded(w, rng, int(rng.choice([64, 64, 128])))
            elif pick < 0.65:
                n = 64
                length = int(rng.integers(1, 64 * n + 40))
                if length == 64 * n:
                    length += 1
                add_erased(w, rng, n, length, length - 1)
            elif pick < 0.8:
                add_behind(w, rng, int(rng.choice([1, 3, 8])), int(rng.integers(1, 90)))
            else:
                add_ahead(w, rng, int(rng.integers(1, 4)), 64)
    else:
        raise SystemExit("unknown scenario " + name)
    return w


def write(w, out):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "desc.txt"), "w") as f:
        for ncode, blocks, mask, alpha in w.descs:
            f.write("%d %d %d %d\n" % (ncode, blocks, mask, alpha))
    with open(os.path.join(out, "chn.txt"), "w") as f:
        for pkt in w.packets:
            for tag, last, beat in pkt:
                f.write("%x %d %064x\n" % (tag, last, beat))
    with open(os.path.join(out, "pkt.txt"), "w") as f:
        start = 0
        for pkt in w.packets:
            f.write("%d %d\n" % (start, len(pkt)))
            start += len(pkt)
    with open(os.path.join(out, "tok.txt"), "w") as f:
        for tok in w.tokens:
            f.write("%d %d %d %d %d %d %d\n" % tok)
    with open(os.path.join(out, "cword.txt"), "w") as f:
        for word in w.words:
            f.write("%0287x\n" % word)
    with open(os.path.join(out, "rec.txt"), "w") as f:
        for rec in w.records:
            f.write("%d %d %d %d %d %d %d\n" % rec)
    with open(os.path.join(out, "count.txt"), "w") as f:
        f.write("%d %d %d %d %d %d\n" % (len(w.descs), len(w.packets), len(w.tokens), len(w.words),
                                         len(w.records), w.errors))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--scenario", default="basic")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    write(scenario(args.scenario, rng), args.out)


if __name__ == "__main__":
    main()
