#!/usr/bin/env python3
"""Accuracy of the estimator's bit-exact model against its double-precision twin."""

import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

# one core per worker process
for var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(var, "1")

import numpy as np  # noqa: E402

from cemodel import channel as C  # noqa: E402
from cemodel import fmt as F  # noqa: E402
from cemodel import slot as S  # noqa: E402
from cemodel import twin as T  # noqa: E402

MSE_TARGET_DB = 0.1
NOISE_TARGET = 0.02
NCODE = {64: 0, 128: 1, 256: 2}


def widest_m(n, taps):
    """Largest noise window exponent that the descriptor allows beside L taps."""
    m = F.M_MAX
    while taps + (1 << m) > n // 4:
        m -= 1
    return m


def grid(sizes, snrs, spreads):
    points = []
    for n in sizes:
        for taps in (n // 8 + 1, n // 16):
            for snr in snrs:
                for spread in spreads:
                    points.append(dict(n=n, taps=taps, m=widest_m(n, taps), delay=min(taps - 1, n // 8),
                                       snr=snr, spread=spread))
    return points


def round_output(x):
    """Q11.0 estimate from a float one, rounded half up and saturated as the model does."""
    re = np.clip(np.floor(x.real + 0.5), -(1 << (F.EST_W - 1)), (1 << (F.EST_W - 1)) - 1)
    im = np.clip(np.floor(x.imag + 0.5), -(1 << (F.EST_W - 1)), (1 << (F.EST_W - 1)) - 1)
    return re + 1j * im


def run_point(point, slots, seed):
    """Error sums per user and noise estimates over the slots of one point."""
    n = point["n"]
    rng = np.random.default_rng([seed, n, point["taps"], int(point["snr"] * 10), int(point["spread"] * 10)])
    err_model = np.zeros(F.NUSR)
    err_round = np.zeros(F.NUSR)
    err_twin = np.zeros(F.NUSR)
    noise_model = 0.0
    noise_twin = 0.0
    saturated = 0
    for _ in range(slots):
        q = 2 * int(rng.integers(0, n)) + 1
        desc = F.Desc(ncode=NCODE[n], mask=0xFF, q=q, taps=point["taps"], m=point["m"], t=0)
        data = C.Slot(rng, desc, snr_db=point["snr"], spread_db=point["spread"], max_delay=point["delay"],
                      last_at_max=True)
        out = S.estimate(desc, data.ya_re, data.ya_im, data.yb_re, data.yb_im)
        twin = T.estimate(desc, data.ya_re + 1j * data.ya_im, data.yb_re + 1j * data.yb_im)

        h_model = out["h_re"] + 1j * out["h_im"]
        err_model += np.sum(np.abs(h_model - data.h_true) ** 2, axis=(0, 2))
        err_round += np.sum(np.abs(round_output(twin["h"]) - data.h_true) ** 2, axis=(0, 2))
        err_twin += np.sum(np.abs(twin["h"] - data.h_true) ** 2, axis=(0, 2))

        # noise_var is UQ14.2, the twin gives sigma^2 in LSB^2
        noise_model += out["noise_var"] / 4.0
        noise_twin += twin["sigma2"]
        saturated += sum(out["sat"])

    count = slots * F.NANT * n
    return dict(point, mse_model=err_model / count, mse_round=err_round / count, mse_twin=err_twin / count,
                noise_ratio=noise_model / noise_twin, saturated=saturated, slots=slots)


def judge(result):
    """Worst user's dB difference, the point's verdict and what went wrong."""
    values = [result["mse_model"], result["mse_round"], result["mse_twin"], np.array([result["noise_ratio"]])]
    if not all(np.all(np.isfinite(v)) and np.all(v > 0) for v in values):
        return float("nan"), False, "result not finite or not positive"
    diff = 10 * np.log10(result["mse_model"]) - 10 * np.log10(result["mse_round"])
    worst = float(diff[np.argmax(np.abs(diff))])
    misses = []
    if abs(worst) > MSE_TARGET_DB:
        misses.append("MSE")
    if abs(result["noise_ratio"] - 1.0) > NOISE_TARGET:
        misses.append("noise")
    return worst, not misses, " ".join(misses)


def db(x):
    return 10 * np.log10(np.mean(x))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--slots", type=int, default=100, help="slots per point")
    parser.add_argument("--n", type=int, nargs="+", default=[64, 128, 256], choices=[64, 128, 256])
    parser.add_argument("--snr", type=float, nargs="+", default=[0, 10, 20, 30])
    parser.add_argument("--spread", type=float, nargs="+", default=[0, 20])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--out", help="also write the table to this file")
    args = parser.parse_args(argv)

    lines = []

    def emit(text):
        print(text, flush=True)
        lines.append(text)

    start = time.time()
    points = grid(args.n, args.snr, args.spread)
    emit("Estimator accuracy, bit-exact model against its double-precision twin, %d slots per point, T = 0"
         % args.slots)
    emit("Channel level %.0f LSB rms for the strongest user, 3 paths, the last at the largest delay."
         % C.LEVEL)
    emit("MSE in dB of LSB^2 against the true channel, mean over users. Diff is the worst user's model MSE")
    emit("against the twin rounded to Q11.0. Noise is the mean model noise estimate over the twin's.")
    emit("")
    head = "%4s %3s %2s %5s %4s %6s | %8s %8s %8s | %7s | %7s %5s | %s" % (
        "N", "L", "m", "delay", "SNR", "spread", "model", "twin Q11", "twin", "diff dB", "noise", "sat", "result")
    emit(head)

    failed = []
    worst_diff = 0.0
    worst_noise = 0.0
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_point, p, args.slots, args.seed) for p in points]
        for point, future in zip(points, futures):
            label = "%4d %3d %2d %5d %4.0f %6.0f" % (point["n"], point["taps"], point["m"], point["delay"],
                                                   point["snr"], point["spread"])
            try:
                result = future.result()
            except Exception as exc:  # a point that cannot be computed fails
                emit("%s | could not be computed: %s" % (label, exc))
                failed.append(label)
                continue
            worst, ok, why = judge(result)
            if result["slots"] != args.slots:
                ok, why = False, "slot count"
            if not ok:
                failed.append(label)
            if np.isfinite(worst):
                worst_diff = max(worst_diff, abs(worst))
                worst_noise = max(worst_noise, abs(result["noise_ratio"] - 1.0))
            emit("%s | %8.3f %8.3f %8.3f | %7.3f | %7.4f %5d | %s" % (
                label, db(result["mse_model"]), db(result["mse_round"]), db(result["mse_twin"]), worst,
                result["noise_ratio"], result["saturated"], "pass" if ok else "FAIL " + why))

    emit("")
    emit("Worst MSE difference %.3f dB (limit %.2f), worst noise estimate ratio error %.2f %% (limit %.0f %%)"
         % (worst_diff, MSE_TARGET_DB, 100 * worst_noise, 100 * NOISE_TARGET))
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
