#!/usr/bin/env python3
"""Transform unit test vectors from the reference model."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from bzmodel import arith  # noqa: E402

NUSR = 8
NCODES = {64: 0, 128: 1, 256: 2}
FULL = (1 << 17) - 1
PT_HDL_LSB = 0
PT_NCODE_LSB = 2
PT_FINAL_BIT = 4
PT_PASS1_BIT = 5


def pack_pt(hdl, n, final, pass1):
    return (hdl << PT_HDL_LSB) | (NCODES[n] << PT_NCODE_LSB) | (final << PT_FINAL_BIT) | (pass1 << PT_PASS1_BIT)


def random_samples(rng, n, kind):
    if kind == "random":
        return [(rng.randint(-FULL - 1, FULL), rng.randint(-FULL - 1, FULL)) for _ in range(n)]
    if kind == "small":
        return [(rng.randint(-FULL // 8, FULL // 8), rng.randint(-FULL // 8, FULL // 8)) for _ in range(n)]
    if kind == "max":
        return [(FULL, FULL)] * n
    if kind == "min":
        return [(-FULL - 1, -FULL - 1)] * n
    if kind == "alternate":
        return [(FULL, -FULL - 1) if i % 2 else (-FULL - 1, FULL) for i in range(n)]
    if kind == "impulse":
        return [(FULL, -FULL - 1) if i == 0 else (0, 0) for i in range(n)]
    if kind == "corners":
        return [(rng.choice((FULL, -FULL - 1, 0)), rng.choice((FULL, -FULL - 1, 0))) for _ in range(n)]
    raise ValueError(kind)


def check_against_float(rng):
    """The fixed transforms against numpy.fft, below saturation."""
    worst = 0.0
    worst_trip = 0.0
    for n in (64, 128, 256):
        nlog = n.bit_length() - 1
        for _ in range(8):
            x = random_samples(rng, n, "small")
            xc = np.array([complex(*v) for v in x])
            order = [arith.bitrev(p, nlog) for p in range(n)]

            fwd = arith.dft_fixed(x, n)
            ref = np.fft.fft(xc) * (2.0 ** -(nlog // 2)) if nlog % 2 == 0 else np.fft.fft(xc) / 8.0
            got = np.array([complex(*fwd[p]) for p in range(n)])
            err = np.abs(got - ref[order]).max()
            worst = max(worst, err)
            if err > 16.0:
                raise SystemExit("dft_fixed N={} off numpy by {:.1f} LSB".format(n, err))

            inv = arith.idft_fixed(x, n)
            spec = np.zeros(n, dtype=complex)
            spec[order] = xc
            ref = np.fft.ifft(spec) * n * (2.0 ** -(nlog // 2) if nlog % 2 == 0 else 1.0 / 16.0)
            got = np.array([complex(*v) for v in inv])
            err = np.abs(got - ref).max()
            worst = max(worst, err)
            if err > 16.0:
                raise SystemExit("idft_fixed N={} off numpy by {:.1f} LSB".format(n, err))

            # The pair is an exact inverse up to rounding
            back = arith.dft_fixed(inv, n)
            err = max(abs(complex(*back[p]) - complex(*x[p])) for p in range(n))
            if err > 24.0:
                raise SystemExit("N={} round trip off by {:.1f} LSB".format(n, err))
            worst_trip = max(worst_trip, err)
    return worst, worst_trip


def sample_hex(lanes):
    return "{:018x}".format(arith.pack_cvec(lanes, 18))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--scenario", required=True, choices=("mixed", "stream", "drain", "switch"))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    worst, worst_trip = check_against_float(rng)

    if args.scenario == "stream":
        sizes = [256] * 3 + [64] * 3 + [128] * 3
        gaps = [0] * len(sizes)
    elif args.scenario == "drain":
        sizes = [64, 128, 256, 256, 128, 64]
        gaps = [0] + [1500] * (len(sizes) - 1)
    elif args.scenario == "switch":
        # Every ordered pair of sizes back to back, then a shuffled tail
        sizes = [256, 64, 256, 128, 64, 128, 256, 256, 64, 64, 128, 128]
        tail = [64, 128, 256] * 3
        rng.shuffle(tail)
        sizes += tail
        gaps = [0] * len(sizes)
    else:
        sizes = [rng.choice((64, 128, 256)) for _ in range(14)]
        gaps = [rng.choice((0, 0, 0, 5, 40, 300)) for _ in sizes]
    kinds = ["random", "random", "max", "min", "alternate", "impulse", "corners"]

    os.makedirs(args.out, exist_ok=True)
    meta, idft_in, idft_out, dft_in, dft_out = [], [], [], [], []
    for index, n in enumerate(sizes):
        final = 1 if (args.scenario in ("mixed", "switch") and rng.random() < 0.3) else 0
        hdl = index % 4
        pt = pack_pt(hdl, n, final, 1 if index % 3 == 0 else 0)
        meta.append("{:08x}".format((gaps[index] << 16) | (final << 8) | pt))

        # IDFT, input in arrival order (position j holds X[bitrev(j)])
        kind = kinds[index % len(kinds)] if index < len(kinds) else rng.choice(kinds)
        users = [random_samples(rng, n, kind if u % 2 == 0 else "random") for u in range(NUSR)]
        for j in range(n):
            idft_in.append("{:072x}".format(arith.pack_cvec([users[u][j] for u in range(NUSR)], 18)))
        times = [arith.idft_fixed(users[u], n) for u in range(NUSR)]
        for t in range(n):
            for c in range(4):
                idft_out.append(sample_hex([times[2 * c][t], times[2 * c + 1][t]]))

        # DFT of a non-final frame, natural order in, written at k
        if not final:
            kind = rng.choice(kinds)
            users = [random_samples(rng, n, kind if u % 3 == 0 else "random") for u in range(NUSR)]
            for t in range(n):
                for c in range(4):
                    dft_in.append(sample_hex([users[2 * c][t], users[2 * c + 1][t]]))
            freqs = [arith.dft_fixed(users[u], n) for u in range(NUSR)]
            for p in range(n):
                dft_out.append("{:072x}".format(arith.pack_cvec([freqs[u][p] for u in range(NUSR)], 18)))

    for name, lines in (("meta", meta), ("idft_in", idft_in), ("idft_out", idft_out),
                        ("dft_in", dft_in), ("dft_out", dft_out)):
        with open(os.path.join(args.out, name + ".hex"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "counts.txt"), "w") as handle:
        handle.write("{} {} {}\n".format(len(meta), len(idft_out), len(dft_out)))
    print("{}: {} frames, model within {:.2f} LSB of numpy.fft, round trip within {:.2f} LSB".format(
        args.scenario, len(meta), worst, worst_trip))


if __name__ == "__main__":
    main()
