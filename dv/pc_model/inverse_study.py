#!/usr/bin/env python3
"""Error of the model's inverse against the bound of the design specification."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import numpy as np  # noqa: E402

from pcmodel import arith as A  # noqa: E402
from pcmodel import channel as CH  # noqa: E402

ROWS = [
    ("equal users, alpha for 30 dB", dict()),
    ("equal users, alpha for 0 dB", dict(snr=0.0)),
    ("spread 20 dB, alpha for 30 dB", dict(spread=20.0)),
    ("spread 20 dB, alpha 0", dict(spread=20.0, alpha=0)),
    ("user 7 20 dB down, alpha 0", dict(user_db=[0] * 7 + [-20], alpha=0)),
    ("user 7 30 dB down, alpha 0", dict(user_db=[0] * 7 + [-30], alpha=0)),
    ("mask 0x7F, users 4-6 20 dB down", dict(mask=0x7F, user_db=[0, 0, 0, 0, -20, -20, -20, 0])),
    ("mask 0x35, spread 20 dB", dict(mask=0x35, spread=20.0)),
    ("mask 0x01", dict(mask=0x01)),
    ("near-singular 0.1, alpha 0", dict(near=0.1, alpha=0)),
    ("near-singular 0.03, alpha 0", dict(near=0.03, alpha=0)),
    ("near-singular 0.02, spread 20 dB, alpha 0", dict(near=0.02, spread=20.0, alpha=0)),
    ("near-singular 0.01, alpha 0", dict(near=0.01, alpha=0)),
]


def study(rng, n, slots, mask=0xFF, spread=0.0, user_db=None, snr=30.0, alpha=None, near=0.0):
    """Worst ratio to the spec bound and to the equilibration-aware bound, with failure counts."""
    out = dict(count=0, clamped=0, spec=0.0, spec_fail=0, aware=0.0, aware_fail=0)
    for _ in range(slots):
        ch = CH.Channel(rng, n, spread_db=spread, user_db=user_db, near_singular=near)
        h_re, h_im = A.layout(ch.h_re, ch.h_im)
        g = A.gram(h_re, h_im, mask, CH.alpha_for(snr) if alpha is None else alpha)
        inv = A.inverse(g["cd"], g["co_re"], g["co_im"], g["s"], mask)
        for k, (spec, aware) in enumerate(zip(*A.inverse_error_ratios(g["cd"], g["co_re"], g["co_im"], inv))):
            if inv["clamp"][k].any():
                out["clamped"] += 1
                continue
            out["count"] += 1
            out["spec"] = max(out["spec"], spec)
            out["aware"] = max(out["aware"], aware)
            out["spec_fail"] += int(spec > 1.0)
            out["aware_fail"] += int(aware > 1.0)
    return out


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--slots", type=int, default=4)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    print("%-44s %6s %7s | %9s %6s | %9s %6s" % ("channel", "tested", "clamped", "unscaled", "fail", "design", "fail"))
    for name, kw in ROWS:
        r = study(rng, args.n, args.slots, **kw)
        print("%-44s %6d %7d | %9.3f %6d | %9.3f %6d" % (name, r["count"], r["clamped"], r["spec"], r["spec_fail"],
                                                         r["aware"], r["aware_fail"]))


if __name__ == "__main__":
    main()
