#!/usr/bin/env python3
"""Accuracy and power of the precoder's bit-exact model against its double-precision twin."""

import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from fractions import Fraction

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

# one core per worker process
for var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(var, "1")

import numpy as np  # noqa: E402

from pcmodel import arith as A  # noqa: E402
from pcmodel import channel as CH  # noqa: E402
from pcmodel import fmt as F  # noqa: E402
from pcmodel import twin as T  # noqa: E402

SINR_TARGET_DB = 0.15
LIMITING_MIN = 0.98
POWER_MARGIN = 1.02
NCODE = {64: 0, 128: 1, 256: 2}
WEAK_MASKED = dict(mask=0x7F, user_db=[0.0, 0.0, 0.0, 0.0, -20.0, -20.0, -20.0, 0.0])


def grid(sizes, snrs, spreads, masked_snrs):
    points = []
    for n in sizes:
        for snr in snrs:
            for spread in spreads:
                points.append(dict(n=n, snr=snr, spread=spread, mask=0xFF, user_db=None, label="spread %g" % spread))
        for snr in masked_snrs:
            points.append(dict(n=n, snr=snr, spread=0.0, label="mask 7F", **WEAK_MASKED))
    return points


def limiting_fraction(slot):
    """beta^2 S_ref p_c / P_c of the limiting antenna, exactly."""
    beta = slot.beta
    c = beta["c"]
    z = 2 * beta["be"] + slot.r + 2 - slot.desc.nlog
    return float(Fraction(beta["bm"] ** 2 * slot.acc[c]) * Fraction(2) ** z / slot.limits[c])


def run_point(point, slots, blocks, seed):
    """Per-user signal and error sums of model and twin, and the power figures of one point."""
    n = point["n"]
    rng = np.random.default_rng([seed, n, int(point["snr"] * 10), int(point["spread"] * 10), point["mask"]])
    act = np.array(F.active(point["mask"]))
    alpha = CH.alpha_for(point["snr"])
    sums = {k: np.zeros(F.NUSR) for k in ("sig_m", "err_m", "sig_t", "err_t")}
    count = 0
    tx_twin = 0.0
    power = np.zeros(F.NANT)
    limit_sum = np.zeros(F.NANT)
    bound_ok = True
    limiting_min = 1.0
    steps = 0
    saturated = 0
    clamps = 0
    sym_power = 0.0
    limiting_power = []
    received = []
    for _ in range(slots):
        ch = CH.Channel(rng, n, spread_db=point["spread"], user_db=point["user_db"])
        limits = CH.limits_for(rng)
        desc = F.Desc(ncode=NCODE[n], blocks=blocks, mask=point["mask"], alpha=alpha)
        slot = A.Slot(desc, ch.h_re, ch.h_im, limits)
        twin = T.prepare(ch.h, point["mask"], alpha, limits)
        bound_ok &= slot.power_bound_holds()
        limiting_min = min(limiting_min, limiting_fraction(slot))
        steps += slot.beta["steps"]
        clamps += slot.clamps
        h = np.transpose(ch.h_true, (2, 0, 1))
        ys_m, ys_t, ss = [], [], []
        slot_power = 0.0
        for _ in range(blocks):
            s_re, s_im = CH.qam(rng, (n, F.NUSR))
            s = np.where(act[None, :], s_re + 1j * s_im, 0)
            x_re, x_im, sat = slot.block(s_re, s_im)
            saturated += sat
            xm = x_re + 1j * x_im
            xt = T.precode(twin, s_re + 1j * s_im, point["mask"])
            power += (np.abs(xm) ** 2).sum(axis=0)
            slot_power += (np.abs(xm[:, slot.beta["c"]]) ** 2).sum()
            limit_sum += np.asarray(limits, dtype=float) * F.LIMIT_UNIT * n
            tx_twin += (np.abs(xt) ** 2).sum()
            sym_power += (np.abs(s[:, act]) ** 2).sum()
            ys_m.append(np.einsum("kau,ka->ku", h, xm))
            ys_t.append(np.einsum("kau,ka->ku", h, xt))
            ss.append(s)
            count += n
        received.append((np.concatenate(ys_m), np.concatenate(ys_t), np.concatenate(ss)))
        limiting_power.append(slot_power / (blocks * n * limits[slot.beta["c"]] * F.LIMIT_UNIT))
    # the point's noise: a user at the channel level over the twin's transmit power
    noise = (tx_twin / count) * CH.LEVEL ** 2 / 10 ** (point["snr"] / 10)
    for y_m, y_t, s in received:
        for y, sig, err in ((y_m, "sig_m", "err_m"), (y_t, "sig_t", "err_t")):
            energy = (np.abs(s) ** 2).sum(axis=0)
            gain = (y * np.conj(s)).sum(axis=0) / np.where(energy > 0, energy, 1)
            sums[sig] += np.abs(gain) ** 2 * energy
            sums[err] += (np.abs(y - gain * s) ** 2).sum(axis=0)
    with np.errstate(divide="ignore", invalid="ignore"):
        sinr_m = 10 * np.log10(sums["sig_m"] / (sums["err_m"] + count * noise))
        sinr_t = 10 * np.log10(sums["sig_t"] / (sums["err_t"] + count * noise))
    return dict(point, sinr_m=sinr_m[act], sinr_t=sinr_t[act], power_ratio=power / limit_sum, bound_ok=bound_ok,
                limiting_min=limiting_min, steps=steps, saturated=saturated, clamps=clamps, slots=slots,
                blocks=slots * blocks, sym_ratio=sym_power / (count * act.sum() * F.S_REF),
                limiting_power=float(np.mean(limiting_power)))


def judge(result):
    """Worst user's dB difference, the point's verdict and what went wrong."""
    values = [result["sinr_m"], result["sinr_t"], result["power_ratio"]]
    if not all(np.all(np.isfinite(v)) for v in values) or result["sinr_m"].size == 0:
        return float("nan"), False, "result not finite"
    diff = result["sinr_m"] - result["sinr_t"]
    worst = float(diff[np.argmax(np.abs(diff))])
    misses = []
    if abs(worst) > SINR_TARGET_DB:
        misses.append("SINR")
    if not result["bound_ok"]:
        misses.append("bound")
    if result["limiting_min"] < LIMITING_MIN:
        misses.append("limiting")
    if result["power_ratio"].max() > POWER_MARGIN:
        misses.append("power")
    return worst, not misses, " ".join(misses)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--slots", type=int, default=20, help="slots per point")
    parser.add_argument("--blocks", type=int, default=10, help="blocks per slot")
    parser.add_argument("--n", type=int, nargs="+", default=[64, 128, 256], choices=[64, 128, 256])
    parser.add_argument("--snr", type=float, nargs="+", default=[0, 10, 20, 30])
    parser.add_argument("--spread", type=float, nargs="+", default=[0, 20])
    parser.add_argument("--masked-snr", type=float, nargs="*", default=[0, 10, 20, 30])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--out", help="also write the table to this file")
    args = parser.parse_args(argv)

    lines = []

    def emit(text):
        print(text, flush=True)
        lines.append(text)

    start = time.time()
    points = grid(args.n, args.snr, args.spread, args.masked_snr)
    emit("Precoder accuracy, bit-exact model against its double-precision twin with the same alpha,")
    emit("%d slots of %d blocks per point, 16-QAM at RMS 4096, channel level %.0f LSB, 4 paths within N/8,"
         % (args.slots, args.blocks, CH.LEVEL))
    emit("limits spread over 3 dB below 1024. SINR per user at the receivers over the double channel, the model's")
    emit("16-bit output or the twin's float output, and the point's noise. Diff is the worst user's model minus twin.")
    emit("Limit is the least beta^2 S_ref p_c / P_c over the slots, pwr the largest measured mean output power")
    emit("of an antenna over the point's blocks against its limit, lim the measured power of each slot's limiting")
    emit("antenna against its limit, mean over the slots.")
    emit("")
    head = "%4s %4s %-10s | %7s %7s %7s | %7s | %6s %7s %5s %5s %5s %5s %6s | %s" % (
        "N", "SNR", "users", "model", "twin", "worst", "diff", "bound", "limit%", "pwr%", "lim%", "steps", "clamp",
        "sat", "result")
    emit(head)

    failed = []
    worst_diff = 0.0
    worst_limiting = 1.0
    worst_power = 0.0
    worst_limiting_power = 0.0
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_point, p, args.slots, args.blocks, args.seed) for p in points]
        for point, future in zip(points, futures):
            label = "%4d %4.0f %-10s" % (point["n"], point["snr"], point["label"])
            try:
                result = future.result()
            except Exception as exc:  # a point that cannot be computed fails
                emit("%s | could not be computed: %s" % (label, exc))
                failed.append(label)
                continue
            worst, ok, why = judge(result)
            if result["blocks"] != args.slots * args.blocks:
                ok, why = False, "block count"
            if not ok:
                failed.append(label)
            if np.isfinite(worst):
                worst_diff = max(worst_diff, abs(worst))
            worst_limiting = min(worst_limiting, result["limiting_min"])
            worst_power = max(worst_power, float(np.max(result["power_ratio"])))
            worst_limiting_power = max(worst_limiting_power, result["limiting_power"])
            emit("%s | %7.3f %7.3f %7.3f | %7.4f | %6s %7.3f %5.1f %5.1f %5d %5d %6d | %s" % (
                label, np.mean(result["sinr_m"]), np.mean(result["sinr_t"]), np.min(result["sinr_m"]), worst,
                "exact" if result["bound_ok"] else "FAIL", 100 * result["limiting_min"],
                100 * np.max(result["power_ratio"]), 100 * result["limiting_power"], result["steps"],
                result["clamps"], result["saturated"], "pass" if ok else "FAIL " + why))

    emit("")
    emit("Worst SINR difference %.4f dB (limit %.2f), least limiting antenna %.3f %% (limit %.0f %%),"
         % (worst_diff, SINR_TARGET_DB, 100 * worst_limiting, 100 * LIMITING_MIN))
    emit("largest antenna mean power %.2f %% of its limit (limit %.0f %%), limiting antennas %.2f %%"
         % (100 * worst_power, 100 * POWER_MARGIN, 100 * worst_limiting_power))
    emit("Run time %.0f s" % (time.time() - start))
    if failed:
        emit("FAIL: %d of %d points missed: %s" % (len(failed), len(points),
                                                    "; ".join(" ".join(f.split()) for f in failed)))
    else:
        emit("PASS: all %d points" % len(points))
    if args.out:
        with open(args.out, "w") as f:
            f.write("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
