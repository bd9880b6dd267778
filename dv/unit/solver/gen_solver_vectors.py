#!/usr/bin/env python3
"""Solver unit-test vectors: a run of passes over drawn channels, with the
expected e, t, pivot events and per-pass sums T from the reference model, and
the model's factors D and L with the equilibrated A for the factor checks."""

import argparse
import os

import numpy as np
import scipy.linalg

from bzmodel import arith

NUSR = arith.NUSR
NANT = 64
PT_NCODE_LSB = 2
PT_FINAL_BIT = 4
PT_PASS1_BIT = 5
PT_ERASE_BIT = 6
MIN_GAP = 3
TSUM_W = 26

IN_FIELDS = [("g", arith.G_W), ("z", 288), ("xb", 288), ("lu", 192), ("mask", 8),
             ("pt", 7), ("first", 1), ("last", 1), ("gap", 8)]
OUT_FIELDS = [("e", 288), ("t", 144), ("pivot", 8)]
TSUM_FIELDS = [("tsum", 8 * TSUM_W), ("pt", 7)]
NLOW = NUSR * (NUSR - 1) // 2
LDL_FIELDS = [("d", NUSR * 17), ("l", NLOW * 36), ("adiag", NUSR * 18), ("aoff", NLOW * 36), ("bound", 1)]


def pack(fields, values):
    word = 0
    pos = 0
    for name, width in fields:
        val = values[name]
        assert 0 <= val < (1 << width), (name, val)
        word |= val << pos
        pos += width
    return word, pos


def u18(x):
    return x & ((1 << 18) - 1)


def pack_lower(mat):
    """Entries below the diagonal, row by row, {Im, Re} of 18 bits each."""
    word = 0
    pos = 0
    for i in range(1, NUSR):
        for j in range(i):
            re, im = mat[i][j]
            word |= (u18(re) | (u18(im) << 18)) << pos
            pos += 36
    return word


def bitrev(x, bits):
    return int(format(x, f"0{bits}b")[::-1], 2)


def channel(rng, n, gains_db, taps=6):
    """Frequency-selective channel estimates, Q11.0, shape (n, NANT, NUSR)."""
    amp = 10.0 ** (np.asarray(gains_db) / 20.0)
    profile = np.exp(-np.arange(taps) / 2.0)
    profile /= np.sqrt(profile.sum())
    t = (rng.standard_normal((taps, NANT, NUSR)) + 1j * rng.standard_normal((taps, NANT, NUSR)))
    t *= profile[:, None, None] / np.sqrt(2.0)
    h = np.fft.fft(t, n=n, axis=0) * amp[None, None, :]
    hq = np.clip(np.round(h.real), -2048, 2047) + 1j * np.clip(np.round(h.imag), -2048, 2047)
    return hq.astype(np.complex128)


def front_end(h, y, mask):
    """Exact G and z of one subcarrier in integers, then the mantissas."""
    hr = h.real.astype(np.int64)
    hi = h.imag.astype(np.int64)
    yr = y.real.astype(np.int64)
    yi = y.imag.astype(np.int64)
    g_re = hr.T @ hr + hi.T @ hi
    g_im = hr.T @ hi - hi.T @ hr
    z_re = hr.T @ yr + hi.T @ yi
    z_im = hr.T @ yi - hi.T @ yr
    s = arith.block_exponent([int(g_re[u, u]) for u in range(NUSR)], mask)
    gd = [arith.sat(arith.rnd(int(g_re[u, u]), s), 18) for u in range(NUSR)]
    go = [(arith.sat(arith.rnd(int(g_re[u, v]), s), 18), arith.sat(arith.rnd(int(g_im[u, v]), s), 18))
          for (u, v) in arith.OFF_PAIRS]
    sz = s + arith.Z_OFFSET
    zm = [(arith.sat(arith.rnd(int(z_re[u]), sz), 18), arith.sat(arith.rnd(int(z_im[u]), sz), 18))
          for u in range(NUSR)]
    return gd, go, s, zm


class Run:
    def __init__(self, rng):
        self.rng = rng
        self.inputs = []
        self.outputs = []
        self.tsums = []
        self.ldls = []
        self.stats = dict(subcarriers=0, checked_float=0, clamped=0, max_err=0.0, max_err_ratio=0.0,
                          ldl_checked=0)

    def add_pass(self, name, n, hdl, pass1, final, erase, mask, noise_var, gains_db=None,
                 near_singular=False, random_words=False, lu_span=30.0, gap_mode="ii", lu_big=False):
        rng = self.rng
        bits = n.bit_length() - 1
        ncode = arith.NCODE_OF_N[n]
        pt = hdl | (ncode << PT_NCODE_LSB) | (int(final) << PT_FINAL_BIT)
        pt |= (int(pass1) << PT_PASS1_BIT) | (int(erase) << PT_ERASE_BIT)
        if gains_db is None:
            gains_db = rng.uniform(50.0, 60.0, NUSR)
        h = channel(rng, n, gains_db)
        if near_singular:
            # user 1 nearly copies user 0
            h[:, :, 1] = np.round(h[:, :, 0] * 0.999 + 2.0 * (rng.standard_normal(h[:, :, 0].shape)
                                                             + 1j * rng.standard_normal(h[:, :, 0].shape)))
        sym = (rng.choice([-1.0, 1.0], (n, NUSR)) + 1j * rng.choice([-1.0, 1.0], (n, NUSR))) / np.sqrt(2.0)
        sigma = np.sqrt(noise_var / 4.0 / 2.0)
        tsum = [0] * NUSR
        for j in range(n):
            k = bitrev(j, bits)
            noise = sigma * (rng.standard_normal(NANT) + 1j * rng.standard_normal(NANT))
            y = h[k] @ sym[k] + noise
            y = np.clip(np.round(y.real), -32768, 32767) + 1j * np.clip(np.round(y.imag), -32768, 32767)
            if random_words:
                gword = int(rng.integers(0, 1 << 62))
                for _ in range(19):
                    gword = (gword << 62) | int(rng.integers(0, 1 << 62))
                gword &= (1 << arith.G_W) - 1
                gd, go, s = arith.unpack_g(gword)
                zm = [(int(rng.integers(-(1 << 17), 1 << 17)), int(rng.integers(-(1 << 17), 1 << 17)))
                      for _ in range(NUSR)]
            else:
                gd, go, s, zm = front_end(h[k], y, mask)
            if pass1:
                xb = [(0, 0)] * NUSR
                lu = [noise_var] * NUSR
            else:
                xb = [(int(rng.integers(-14000, 14001)), int(rng.integers(-14000, 14001))) for _ in range(NUSR)]
                lu = [min((1 << 24) - 1, int(noise_var * rng.uniform(1.0, lu_span))) for _ in range(NUSR)]
            if lu_big:
                lu = [int(rng.integers(1 << 22, 1 << 24)) for _ in range(NUSR)]
            res = arith.solve_subcarrier(gd, go, s, zm, xb, lu, mask, erase, pass1, detail=True)
            bound = self.check_float(res, mask, erase)
            self.ldls.append(dict(
                d=sum(res["d"][j] << (17 * j) for j in range(NUSR)),
                l=pack_lower(res["l"]),
                adiag=sum(u18(res["a"][u][u][0]) << (18 * u) for u in range(NUSR)),
                aoff=pack_lower(res["a"]),
                bound=int(bound)))
            for u in range(NUSR):
                tsum[u] += res["t"][u]
            if gap_mode == "ii" or not self.inputs:
                gap = MIN_GAP
            else:
                gap = int(rng.choice([MIN_GAP, MIN_GAP, MIN_GAP + 1, MIN_GAP + 5, 40]))
            xb_in = xb if not pass1 else [(int(rng.integers(-9000, 9000)), 0) for _ in range(NUSR)]
            self.inputs.append(dict(
                g=arith.pack_g(gd, go, s), z=arith.pack_cvec(zm), xb=arith.pack_cvec(xb_in),
                lu=sum(lu[u] << (24 * u) for u in range(NUSR)), mask=mask, pt=pt,
                first=int(j == 0), last=int(j == n - 1), gap=gap))
            self.outputs.append(dict(
                e=arith.pack_cvec(res["e"]),
                t=sum(res["t"][u] << (18 * u) for u in range(NUSR)),
                pivot=sum(int(res["pivot"][u]) << u for u in range(NUSR))))
            self.stats["subcarriers"] += 1
        self.tsums.append(dict(tsum=sum(tsum[u] << (TSUM_W * u) for u in range(NUSR)), pt=pt))
        print(f"  pass {name}: N={n} hdl={hdl} pass1={int(pass1)} erase={int(erase)} mask={mask:02x} "
              f"noise_var={noise_var} T={tsum}")

    def check_float(self, res, mask, erase):
        """Sanity bounds: the model against a float solve and the LDL error bound.
        Returns whether the bound applies, which the testbench also checks on
        the RTL's factors."""
        act = [u for u in range(NUSR) if (mask >> u) & 1]
        if erase or not act:
            return False
        amat = np.array([[complex(*res["a"][i][j]) for j in range(NUSR)] for i in range(NUSR)])
        if any(res["dt"][j] < res["floor"] for j in range(NUSR)):
            self.stats["clamped"] += 1
            return False
        # |L D L^H - A| <= 2^-9 max(Aii, Ajj) + 4 at the stored L and D
        lmat = np.eye(NUSR, dtype=complex)
        for i in range(NUSR):
            for j in range(i):
                lmat[i, j] = complex(*res["l"][i][j]) / 4096.0
        ldl = lmat @ np.diag(np.array(res["d"], dtype=float)) @ lmat.conj().T
        diag = np.real(np.diag(amat))
        bound = 2.0 ** -9 * np.maximum.outer(diag, diag) + 4.0
        worst = np.max(np.abs(ldl - amat) - bound)
        if worst > 0:
            raise SystemExit(f"LDL error bound exceeded by {worst}")
        self.stats["ldl_checked"] += 1
        # e against scipy on the same A and r, for well-conditioned A
        if np.linalg.cond(amat) > 1e3:
            return True
        # A and r are equilibrated by Q = diag(2^q), and zm is scaled one bit further than G
        r = np.array([complex(*res["r"][u]) for u in range(NUSR)])
        qscale = 2.0 ** np.array(res["q"])
        ef = qscale * scipy.linalg.solve(amat, r, assume_a="her") * 2.0 ** arith.Z_OFFSET
        em = np.array([complex(*res["e"][u]) for u in range(NUSR)]) / 2.0 ** 14
        # Every sum is rounded to 12 fraction bits relative to its row, so the
        # error grows with the spread of the pivots (kappa)
        kappa = np.max(diag) / min(res["d"])
        err = np.abs(em - ef)[act]
        limit = ((2.0 ** -8 + 2.0 ** -10 * kappa * np.max(np.abs(ef))) * qscale)[act]
        sat_free = np.all(np.abs(ef) < 7.9)
        if sat_free:
            if np.any(err > limit):
                raise SystemExit(f"model e differs from the float solve: err {err} limit {limit}")
            self.stats["checked_float"] += 1
            self.stats["max_err"] = max(self.stats["max_err"], float(np.max(err)))
            self.stats["max_err_ratio"] = max(self.stats["max_err_ratio"], float(np.max(err / limit)))
        return True

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        for fname, fields, rows in (("sol_in.hex", IN_FIELDS, self.inputs),
                                    ("sol_exp.hex", OUT_FIELDS, self.outputs),
                                    ("sol_tsum.hex", TSUM_FIELDS, self.tsums),
                                    ("sol_ldl.hex", LDL_FIELDS, self.ldls)):
            with open(os.path.join(out, fname), "w") as handle:
                for row in rows:
                    word, width = pack(fields, row)
                    handle.write(f"{word:0{(width + 3) // 4}x}\n")
        with open(os.path.join(out, "sol_count.txt"), "w") as handle:
            handle.write(f"{len(self.inputs)} {len(self.tsums)}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    run = Run(rng)

    def nvar(snr_db, gain_db=45.0):
        # noise_var is 4 E|n|^2 per antenna, against a user at gain_db
        return int(min(65535, max(1, round(4.0 * 10.0 ** ((gain_db - snr_db) / 10.0)))))

    weak = np.full(NUSR, 45.0)
    weak[3] -= 20.0
    run.add_pass("mmse", 64, 0, True, False, False, 0xFF, nvar(10.0), gains_db=rng.uniform(40.0, 48.0, NUSR))
    run.add_pass("feedback", 64, 0, False, False, False, 0xFF, nvar(10.0))
    run.add_pass("weak user", 64, 1, True, False, False, 0xFF, nvar(15.0), gains_db=weak)
    run.add_pass("near singular", 128, 2, False, False, False, 0xFF, 1, near_singular=True,
                 gains_db=rng.uniform(50.0, 60.0, NUSR))
    run.add_pass("inactive", 64, 3, True, False, False, 0xB5, nvar(0.0), gap_mode="random")
    run.add_pass("erased", 64, 0, True, True, True, 0xFF, nvar(10.0), random_words=True)
    run.add_pass("inactive feedback", 64, 1, False, True, False, 0x5E, nvar(5.0), gap_mode="random")
    run.add_pass("full N", 256, 2, False, True, False, 0xFF, nvar(-5.0, 40.0), gap_mode="random",
                 gains_db=rng.uniform(35.0, 42.0, NUSR))
    run.add_pass("random words", 64, 3, False, False, False, 0xFF, 100, random_words=True)
    run.add_pass("no users", 64, 0, True, True, False, 0x00, nvar(10.0))
    run.add_pass("low noise", 64, 1, True, False, False, 0xFF, 1, gains_db=rng.uniform(35.0, 60.0, NUSR))
    run.add_pass("weak feedback", 64, 3, False, True, False, 0xFF, nvar(20.0), gains_db=weak, lu_span=200.0)
    run.add_pass("large loading", 64, 2, False, False, False, 0xE7, 100, random_words=True, lu_big=True,
                 gap_mode="random")
    run.write(args.out)
    print("  stats:", run.stats)


if __name__ == "__main__":
    main()
