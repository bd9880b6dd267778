#!/usr/bin/env python3
"""Check the inverse error bound on the A words the RTL wrote.

For every subcarrier with an active user and no pivot clamp, over the active
users,

    |(C A - I)[i][j]| <= 2^(q[j] - q[i]) (2^-8 dmax / dmin + 2^-11)
                         + 2^(E + f - 7) sum_v |Cn[i][v]|

with C and A rebuilt from the stored values: C = Cn 2^(s-2) from the input
vector and A = Am 2^-ea from the RTL's word, so 2^(E + f - 7) = 2^(s-2-ea).
The pivots d and the equilibration q come from the model.
"""

import argparse
import os
import sys

import numpy as np

from pcmodel import arith as A

NUSR = 8
PAIRS = [(u, v) for u in range(NUSR) for v in range(u + 1, NUSR)]


def read_rows(path):
    with open(path) as fh:
        return [[int(v) for v in line.split()] for line in fh if line.strip()]


def hermitian(diag, off_re, off_im):
    m_re = np.zeros((NUSR, NUSR), dtype=np.int64)
    m_im = np.zeros((NUSR, NUSR), dtype=np.int64)
    for u in range(NUSR):
        m_re[u, u] = diag[u]
    for o, (u, v) in enumerate(PAIRS):
        m_re[u, v] = off_re[o]
        m_im[u, v] = off_im[o]
        m_re[v, u] = off_re[o]
        m_im[v, u] = -off_im[o]
    return m_re, m_im


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vec", required=True, help="folder of inv_in.txt and inv_out.txt")
    parser.add_argument("--rtl", required=True, action="append", help="A words written by the testbench")
    args = parser.parse_args()

    ins = read_rows(os.path.join(args.vec, "inv_in.txt"))
    outs = read_rows(os.path.join(args.vec, "inv_out.txt"))
    mask = np.array([row[0] for row in ins], dtype=np.int64)
    s = np.array([row[1] for row in ins], dtype=np.int64)
    cd = np.array([row[2:10] for row in ins], dtype=np.int64)
    co = np.array([row[10:66] for row in ins], dtype=np.int64)
    model = A.inverse(cd, co[:, 0::2], co[:, 1::2], s, mask)
    pivots = np.asarray(model["d"])
    qexp = np.asarray(model["q"])
    clamp_bits = [row[65] for row in outs]

    failures = 0
    for path in args.rtl:
        rows = read_rows(path)
        if len(rows) != len(ins):
            print(f"{path}: {len(rows)} words for {len(ins)} vectors")
            return 1
        checked = 0
        skipped = 0
        worst = 0.0
        for row in rows:
            n = row[0]
            act = [u for u in range(NUSR) if (mask[n] >> u) & 1]
            if not act or clamp_bits[n]:
                skipped += 1
                continue
            c_re, c_im = hermitian(cd[n], co[n, 0::2], co[n, 1::2])
            a_re, a_im = hermitian(row[1:9], row[9:65:2], row[10:65:2])
            p_re = c_re @ a_re - c_im @ a_im
            p_im = c_re @ a_im + c_im @ a_re
            scale = 2.0 ** (int(s[n]) - 2 - row[65])
            d = pivots[n, act]
            fact = 2.0 ** -8 * d.max() / d.min() + 2.0 ** -11
            for i in act:
                row_sum = float(np.hypot(c_re[i], c_im[i]).sum())
                for j in act:
                    bound = 2.0 ** (int(qexp[n, j]) - int(qexp[n, i])) * fact + scale * row_sum
                    err_re = p_re[i, j] * scale - (1.0 if i == j else 0.0)
                    err_im = p_im[i, j] * scale
                    err = float(np.hypot(err_re, err_im))
                    worst = max(worst, err / bound)
                    if err > bound:
                        failures += 1
                        if failures <= 10:
                            print(f"vector {n} ({i}, {j}): |C A - I| = {err:.3e}, bound {bound:.3e}")
            checked += 1
        print(f"{path}: bound held on {checked} subcarriers, {skipped} skipped (clamped or no user), "
              f"worst error {worst:.3f} of the bound")
    if failures:
        print(f"{failures} entries above the bound")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
