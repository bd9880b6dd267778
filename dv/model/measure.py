#!/usr/bin/env python3
"""Accuracy of the bit-exact model against its double-precision twin."""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bzmodel import channel as C  # noqa: E402
from bzmodel import double as D  # noqa: E402
from bzmodel import tlm  # noqa: E402

NCODE = {64: 0, 128: 1, 256: 2}
FINAL_TARGET_DB = 0.15
FIRST_TARGET_DB = 0.1
SIGN_TARGET = 1e-3


def run_point(rng, n, cp, mods, passes, snr, spread, blocks, per_slot, taps, want_signs=False, ascending=False):
    """Error powers per pass and user for the model and the twin."""
    err_fix = np.zeros((passes, 8))
    err_dbl = np.zeros((passes, 8))
    count = 0
    sign_diff = 0
    sign_total = 0
    while count < blocks:
        nb = min(per_slot, blocks - count)
        gains = -np.linspace(0.0, spread, 8)
        if ascending:
            gains = gains[::-1]
        slot = C.Slot(rng, n, 0xFF, mods, nb, snr_db=snr, user_db=gains, taps=taps, cp=cp)
        desc = tlm.Descriptor(NCODE[n], cp, passes, nb, 0xFF, mods, slot.noise_var)
        ch = tlm.SlotChannel(desc, slot.h_re, slot.h_im)
        y_re = np.stack([b["y_re"] for b in slot.blocks])
        y_im = np.stack([b["y_im"] for b in slot.blocks])
        z_re, z_im = ch.zm(y_re, y_im)
        fix = tlm.detect(desc, ch.gram, z_re, z_im, keep_xt=True)
        dbl = D.detect(slot.h_re + 1j * slot.h_im, y_re + 1j * y_im, slot.noise_var, mods, 0xFF, passes)
        x = np.stack([b["x"] for b in slot.blocks])
        for p in range(passes):
            err_fix[p] += np.sum(np.abs(fix["xt"][p] - x) ** 2, axis=(0, 2))
            err_dbl[p] += np.sum(np.abs(dbl["xt"][p] - x) ** 2, axis=(0, 2))
        if want_signs:
            for u in range(8):
                got = np.stack([fix["llr"][i][u] for i in range(nb)]) >= 0
                ref = dbl["llr"][u] >= 0
                sign_diff += int(np.sum(got != ref))
                sign_total += got.size
        count += nb
    total = count * n
    return 10 * np.log10(err_fix / total), 10 * np.log10(err_dbl / total), sign_diff, sign_total


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", type=int, default=200, help="blocks per point")
    parser.add_argument("--per-slot", type=int, default=10, help="blocks that share one channel draw")
    parser.add_argument("--n", type=int, default=256)
    parser.add_argument("--cp", type=int, default=32)
    parser.add_argument("--passes", type=int, default=4)
    parser.add_argument("--taps", type=int, default=4)
    parser.add_argument("--snr", type=float, nargs="+", default=[0, 10, 20, 30])
    parser.add_argument("--spread", type=float, nargs="+", default=[0, 20])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ascending", action="store_true",
                        help="user 0 weakest instead of strongest (the solver eliminates user 0 first)")
    parser.add_argument("--out", help="also write the table to this file")
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    mods = [0, 1, 2, 3, 0, 1, 2, 3]
    lines = []

    def emit(text):
        print(text)
        lines.append(text)

    start = time.time()
    emit("Accuracy, N = %d, CP = %d, %d passes, %d taps, %d blocks per point, users' modulations %s"
         % (args.n, args.cp, args.passes, args.taps, args.blocks, mods))
    emit("SNR is per antenna for the strongest user. User powers fall evenly over the spread from user %d to user %d."
         % ((7, 0) if args.ascending else (0, 7)))
    emit("MSE in dB of the bias-removed estimate against the sent symbols.")
    emit("")
    emit("%5s %6s %4s %4s | %8s %8s %6s | %8s %8s %6s" % ("SNR", "spread", "user", "mod", "p1 model", "p1 float",
                                                            "delta", "fin model", "fin dbl", "delta"))
    worst_first = 0.0
    worst_final = 0.0
    missed = []
    worst_first_avg = 0.0
    for snr in args.snr:
        for spread in args.spread:
            fix, dbl, _, _ = run_point(rng, args.n, args.cp, mods, args.passes, snr, spread, args.blocks,
                                       args.per_slot, args.taps, ascending=args.ascending)
            point_first = np.max(np.abs(fix[0] - dbl[0]))
            point_final = np.max(np.abs(fix[-1] - dbl[-1]))
            if point_first > FIRST_TARGET_DB or point_final > FINAL_TARGET_DB:
                missed.append("SNR %.0f dB, spread %.0f dB (first %.3f, final %.3f)" % (snr, spread, point_first,
                                                                                       point_final))
            for u in range(8):
                d1 = fix[0, u] - dbl[0, u]
                df = fix[-1, u] - dbl[-1, u]
                worst_first = max(worst_first, abs(d1))
                worst_final = max(worst_final, abs(df))
                emit("%5.0f %6.0f %4d %4d | %8.2f %8.2f %6.3f | %8.2f %8.2f %6.3f" % (
                    snr, spread, u, mods[u], fix[0, u], dbl[0, u], d1, fix[-1, u], dbl[-1, u], df))
            avg = [10 * np.log10(np.mean(10 ** (v / 10))) for v in (fix[0], dbl[0], fix[-1], dbl[-1])]
            worst_first_avg = max(worst_first_avg, abs(avg[0] - avg[1]))
            emit("%5.0f %6.0f %4s %4s | %8.2f %8.2f %6.3f | %8.2f %8.2f %6.3f" % (
                snr, spread, "all", "", avg[0], avg[1], avg[0] - avg[1], avg[2], avg[3], avg[2] - avg[3]))

    # LLR signs at 20 dB, 64-QAM
    qam64 = [2] * 8
    _, _, diff, total = run_point(rng, args.n, args.cp, qam64, args.passes, 20.0, 0.0, args.blocks,
                                  args.per_slot, args.taps, want_signs=True)
    _, _, diff_s, total_s = run_point(rng, args.n, args.cp, qam64, args.passes, 20.0, 20.0, args.blocks,
                                      args.per_slot, args.taps, want_signs=True)
    emit("")
    emit("%-52s %10s %10s %6s" % ("Target", "Measured", "Limit", "Result"))
    emit("%-52s %10.3f %10.3f %6s" % ("Final-pass MSE against the double twin, worst |dB|", worst_final,
                                      FINAL_TARGET_DB, "pass" if worst_final <= FINAL_TARGET_DB else "FAIL"))
    emit("%-52s %10.3f %10.3f %6s" % ("First-pass MSE against float MMSE, worst |dB|", worst_first,
                                      FIRST_TARGET_DB, "pass" if worst_first <= FIRST_TARGET_DB else "FAIL"))
    emit("%-52s %10.3f %10s %6s" % ("  the same on the users' mean MSE, worst |dB|", worst_first_avg, "", ""))
    for label, dd, tt in (("LLR sign disagreement, 20 dB, 64-QAM, no spread", diff, total),
                          ("LLR sign disagreement, 20 dB, 64-QAM, 20 dB spread", diff_s, total_s)):
        rate = dd / max(1, tt)
        emit("%-52s %9.4f%% %9.3f%% %6s" % (label, 100 * rate, 100 * SIGN_TARGET,
                                           "pass" if rate < SIGN_TARGET else "FAIL"))
        emit("  (%d of %d bits)" % (dd, tt))
    emit("")
    emit("Points that miss an MSE target: %s" % ("; ".join(missed) if missed else "none"))
    emit("Run time %.0f s" % (time.time() - start))
    if args.out:
        with open(args.out, "w") as f:
            f.write("\n".join(lines) + "\n")
    ok = worst_final <= FINAL_TARGET_DB and worst_first <= FIRST_TARGET_DB and diff < SIGN_TARGET * total \
        and diff_s < SIGN_TARGET * total_s
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
