#!/usr/bin/env python3
"""Frames and expected results for the transform lane testbench."""

import argparse
import math
import os
import random
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "ce_model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from cemodel import xf  # noqa: E402

W = xf.SAMPLE_W
LO = -(1 << (W - 1))
HI = (1 << (W - 1)) - 1
SIZES = (64, 128, 256)



def lane_latency():
    """CE_FFT_LAT_* of bz_ce_defs.vh, to space frames so that the lane has
    drained before N changes."""
    path = os.path.join(HERE, "..", "..", "..", "rtl", "ce", "bz_ce_defs.vh")
    found = dict(re.findall(r"CE_FFT_LAT_(\d+)\s*=\s*(\d+);", open(path).read()))
    return {size: int(found[str(size)]) for size in SIZES}


LAT = lane_latency()


def bitrev(value, bits):
    return int(format(value, "0{}b".format(bits))[::-1], 2)


def word(sample):
    re, im = sample
    mask = (1 << W) - 1
    return ((im & mask) << W) | (re & mask)


# Frame contents

def impulse(rng, size):
    x = [(0, 0)] * size
    pos = rng.choice([0, 1, size - 1, rng.randrange(size)])
    amp = rng.choice([(HI, 0), (LO, LO), (0, HI), (rng.randint(LO, HI), rng.randint(LO, HI))])
    x[pos] = amp
    return x


def tone(rng, size):
    k = rng.randrange(size)
    amp = HI * rng.choice([1.0, 0.999])
    ph = rng.random() * 2 * math.pi
    return [(int(round(amp * math.cos(2 * math.pi * k * n / size + ph))),
             int(round(amp * math.sin(2 * math.pi * k * n / size + ph)))) for n in range(size)]


def full_range(rng, size):
    return [(rng.randint(LO, HI), rng.randint(LO, HI)) for _ in range(size)]


def extremes(rng, size):
    return [(rng.choice((LO, HI)), rng.choice((LO, HI))) for _ in range(size)]


def constant(rng, size):
    value = rng.choice([(HI, HI), (LO, LO), (LO, HI), (HI, 0)])
    return [value] * size


def small(rng, size):
    lim = 1 << 12
    return [(rng.randint(-lim, lim), rng.randint(-lim, lim)) for _ in range(size)]


KINDS = [impulse, tone, full_range, extremes, constant, small]


# Expected results from the estimator model

def frame_vectors(x, size, inverse):
    """Lane input order and expected lane output order for natural-order x."""
    bits = size.bit_length() - 1
    if inverse:
        lane_in = [x[bitrev(i, bits)] for i in range(size)]
        lane_out = xf.inverse_dft(x, size)
    else:
        lane_in = list(x)
        ref = xf.forward_dft(x, size)
        lane_out = [ref[bitrev(j, bits)] for j in range(size)]
    return lane_in, lane_out


def float_check(x, out, size, inverse):
    """The model against numpy.fft on a frame that cannot saturate."""
    bits = size.bit_length() - 1
    z = np.array([complex(*s) for s in x])
    if inverse:
        ref = np.fft.ifft(z) * size * xf.idft_gain(size)
        got = np.array([complex(*s) for s in out])
    else:
        ref = np.fft.fft(z) * xf.dft_gain(size)
        got = np.array([complex(*out[bitrev(k, bits)]) for k in range(size)])
    err = np.max(np.abs(got - ref))
    if err > 8.0:
        raise SystemExit("model differs from numpy.fft by {:.1f} LSB at N = {}".format(err, size))


# Frame schedules

def schedule(rng, scenario, count):
    """List of (size, gap before the frame, kind)."""
    frames = []
    size = rng.choice(SIZES)
    for idx in range(count):
        if scenario == "directed":
            size = SIZES[(idx // len(KINDS)) % len(SIZES)]
            kind = KINDS[idx % len(KINDS)]
            gap = rng.choice([0, 0, 1, 3, rng.randrange(size)])
        elif scenario == "b2b":
            size = SIZES[(idx * len(SIZES)) // count]
            kind = rng.choice(KINDS)
            gap = 0
        else:
            if rng.random() < 0.25:
                size = rng.choice(SIZES)
            kind = rng.choice(KINDS)
            gap = rng.choice([0, 1, 2, size - 1, size, size + 1, rng.randrange(400)])
        if frames and frames[-1][0] != size:
            gap = max(gap, LAT[frames[-1][0]] + rng.randrange(4))
        frames.append((size, gap, kind))
    if not frames[0][1]:
        frames[0] = (frames[0][0], 5, frames[0][2])
    return frames


def write_lane(path, rng, frames, inverse):
    ncode = {64: 0, 128: 1, 256: 2}
    with open(os.path.join(path, "{}_in.txt".format("inv" if inverse else "fwd")), "w") as fin, \
            open(os.path.join(path, "{}_exp.txt".format("inv" if inverse else "fwd")), "w") as fexp:
        for size, gap, kind in frames:
            x = kind(rng, size)
            lane_in, lane_out = frame_vectors(x, size, inverse)
            if kind is small:
                float_check(x, lane_out, size, inverse)
            fin.write("frame {} {}\n".format(ncode[size], gap))
            for sample in lane_in:
                fin.write("{:011x}\n".format(word(sample)))
            for sample in lane_out:
                fexp.write("{:011x}\n".format(word(sample)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", choices=("directed", "b2b", "gaps"), default="gaps")
    parser.add_argument("--frames", type=int, default=36)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    for inverse in (False, True):
        frames = schedule(rng, args.scenario, args.frames)
        write_lane(args.out, rng, frames, inverse)


if __name__ == "__main__":
    main()
