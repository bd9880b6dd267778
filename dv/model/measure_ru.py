#!/usr/bin/env python3
"""Accuracy of the distributed build's model against the double twin."""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure as M  # noqa: E402
from bzmodel import channel as C  # noqa: E402
from bzmodel import double as D  # noqa: E402
from bzmodel import ru  # noqa: E402
from bzmodel import tlm  # noqa: E402


class Exponents:
    """Range of the frame and block exponents seen over a run."""

    def __init__(self):
        self.seen = {}

    def note(self, name, values):
        values = [int(v) for v in np.ravel(values)]
        low, high = self.seen.get(name, (min(values), max(values)))
        self.seen[name] = (min(low, min(values)), max(high, max(values)))

    def text(self):
        return ", ".join("%s %d to %d" % (name, low, high) for name, (low, high) in sorted(self.seen.items()))


def unit_frames(slot, nb, tag):
    """Every unit's G frame and z frames of one slot, as word lists."""
    g_frames = []
    z_frames = [[] for _ in range(nb)]
    for r in range(ru.NRU):
        ent_re, ent_im = ru.partial_gram(slot.h_re, slot.h_im, r)
        g_frames.append(ru.g_frame(ent_re, ent_im, tag)[0])
        for b in range(nb):
            blk = slot.blocks[b]
            z_re, z_im = ru.partial_mf(slot.h_re, slot.h_im, blk["y_re"], blk["y_im"], r)
            z_frames[b].append(ru.z_frame(z_re, z_im, tag, b)[0])
    return g_frames, z_frames


def combined(desc, g_frames, z_frames, exponents):
    """G and z of the detection, combined from the units' frames."""
    g_parts = [ru.received(ru.KIND_G, words) for words in g_frames]
    exponents.note("G subcarrier", [e for _, _, e in g_parts])
    c_re, c_im, e = ru.combine(g_parts)
    gram = ru.normalize_g(c_re, c_im, e, desc.mask)
    exponents.note("block", gram["s"])
    z_re, z_im = [], []
    for frames in z_frames:
        z_parts = [ru.received(ru.KIND_Z, words) for words in frames]
        exponents.note("z subcarrier", [e for _, _, e in z_parts])
        c_re, c_im, e = ru.combine(z_parts)
        re, im = ru.scale_z(c_re, c_im, e, gram["s"])
        z_re.append(re)
        z_im.append(im)
    return gram, np.stack(z_re), np.stack(z_im)


def check_against_run(desc, g_frames, z_frames, llr):
    """The whole-build model must give the same LLRs from the same frames."""
    streams = []
    for r in range(ru.NRU):
        beats = []
        for words in [g_frames[r]] + [frames[r] for frames in z_frames]:
            beats.extend((int(i == len(words) - 1), w) for i, w in enumerate(words))
        streams.append(beats)
    res = ru.run([desc.words()], streams)
    for b, entry in enumerate(res.blocks):
        for u in range(8):
            if not np.array_equal(entry["llr"][u], llr[b][u]):
                raise SystemExit("measure_ru: combined path and ru.run differ at block %d user %d" % (b, u))


def run_point(rng, n, cp, mods, passes, snr, spread, blocks, per_slot, taps, exponents, want_signs=False,
              ascending=False, cross_check=False):
    """Error powers per pass and user for the distributed model and the twin."""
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
        desc = tlm.Descriptor(M.NCODE[n], cp, passes, nb, 0xFF, mods, slot.noise_var)
        desc.tag = 0

        g_frames, z_frames = unit_frames(slot, nb, desc.tag)
        gram, z_re, z_im = combined(desc, g_frames, z_frames, exponents)
        fix = tlm.detect(desc, gram, z_re, z_im, keep_xt=True)
        if cross_check and count == 0:
            check_against_run(desc, g_frames, z_frames, fix["llr"])

        y_re = np.stack([b["y_re"] for b in slot.blocks])
        y_im = np.stack([b["y_im"] for b in slot.blocks])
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

    # Same seed and draw order as measure.py, so both builds see the same channels
    rng = np.random.default_rng(args.seed)
    mods = [0, 1, 2, 3, 0, 1, 2, 3]
    exponents = Exponents()
    lines = []

    def emit(text):
        print(text, flush=True)
        lines.append(text)

    start = time.time()
    emit("Distributed-build accuracy, %d radio units of %d antennas, N = %d, CP = %d, %d passes, %d taps, "
         "%d blocks per point, users' modulations %s" % (ru.NRU, ru.ANT_PER_RU, args.n, args.cp, args.passes,
                                                         args.taps, args.blocks, mods))
    emit("G and z are combined from the units' frames. SNR is per antenna for the strongest user. "
         "User powers fall evenly over the spread from user %d to user %d." % ((7, 0) if args.ascending else (0, 7)))
    emit("MSE in dB of the bias-removed estimate against the sent symbols.")
    emit("")
    emit("%5s %6s %4s %4s | %8s %8s %6s | %8s %8s %6s" % ("SNR", "spread", "user", "mod", "p1 model", "p1 float",
                                                            "delta", "fin model", "fin dbl", "delta"))
    worst_first = 0.0
    worst_final = 0.0
    worst_first_avg = 0.0
    missed = []
    first_point = True
    for snr in args.snr:
        for spread in args.spread:
            fix, dbl, _, _ = run_point(rng, args.n, args.cp, mods, args.passes, snr, spread, args.blocks,
                                       args.per_slot, args.taps, exponents, ascending=args.ascending,
                                       cross_check=first_point)
            first_point = False
            point_first = np.max(np.abs(fix[0] - dbl[0]))
            point_final = np.max(np.abs(fix[-1] - dbl[-1]))
            if point_first > M.FIRST_TARGET_DB or point_final > M.FINAL_TARGET_DB:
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
                                  args.per_slot, args.taps, exponents, want_signs=True)
    _, _, diff_s, total_s = run_point(rng, args.n, args.cp, qam64, args.passes, 20.0, 20.0, args.blocks,
                                      args.per_slot, args.taps, exponents, want_signs=True)

    emit("")
    emit("%-52s %10s %10s %6s" % ("Target", "Measured", "Limit", "Result"))
    emit("%-52s %10.3f %10.3f %6s" % ("Final-pass MSE against the double twin, worst |dB|", worst_final,
                                      M.FINAL_TARGET_DB, "pass" if worst_final <= M.FINAL_TARGET_DB else "FAIL"))
    emit("%-52s %10.3f %10.3f %6s" % ("First-pass MSE against float MMSE, worst |dB|", worst_first,
                                      M.FIRST_TARGET_DB, "pass" if worst_first <= M.FIRST_TARGET_DB else "FAIL"))
    emit("%-52s %10.3f %10s %6s" % ("  the same on the users' mean MSE, worst |dB|", worst_first_avg, "", ""))
    for label, dd, tt in (("LLR sign disagreement, 20 dB, 64-QAM, no spread", diff, total),
                          ("LLR sign disagreement, 20 dB, 64-QAM, 20 dB spread", diff_s, total_s)):
        rate = dd / max(1, tt)
        emit("%-52s %9.4f%% %9.3f%% %6s" % (label, 100 * rate, 100 * M.SIGN_TARGET,
                                           "pass" if rate < M.SIGN_TARGET else "FAIL"))
        emit("  (%d of %d bits)" % (dd, tt))
    emit("")
    emit("Exponents seen: %s" % exponents.text())
    emit("Points that miss an MSE target: %s" % ("; ".join(missed) if missed else "none"))
    emit("Run time %.0f s" % (time.time() - start))
    if args.out:
        with open(args.out, "w") as f:
            f.write("\n".join(lines) + "\n")
    ok = worst_final <= M.FINAL_TARGET_DB and worst_first <= M.FIRST_TARGET_DB \
        and diff < M.SIGN_TARGET * total and diff_s < M.SIGN_TARGET * total_s
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
