#!/usr/bin/env python3
"""Block error rate of the fixed-point model against the floating-point model.

Both decoders see the same QPSK frames. The SNR (Es/N0) at 1% block error
rate comes from a straight-line fit of log10(BLER) for each, and the gap is
printed.
"""

import argparse
import math
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
import sop_model as model  # noqa: E402

TARGET_BLER = 0.01
CONFIGS = ((40, 432), (140, 1728))
CHUNK = 50


def fast_encode(payload, k, e, rnti):
    """Encoder built from the model tables, which the self-checks tie to py3gpp and sionna."""
    n_log, mode = model.code_params(k, e)
    n = 1 << n_log
    block = list(payload) + model.crc_parity(payload, rnti)
    u = np.zeros(n, np.uint8)
    for leaf, (kind, index) in enumerate(model.leaf_types(k, e)):
        if kind == "payload":
            u[leaf] = block[index]
        elif kind == "crc":
            u[leaf] = block[k + index]
    step = 1
    while step < n:
        view = u.reshape(-1, 2, step)
        view[:, 0, :] ^= view[:, 1, :]
        step *= 2
    interleaved = u[list(model.interleaver_pattern(n))]
    if mode == "repetition":
        return interleaved[np.arange(e) % n]
    if mode == "puncturing":
        return interleaved[n - e :]
    return interleaved[:e]


def run_chunk(job):
    k, e, snr_db, seed, frames, scale = job
    rng = np.random.default_rng(seed)
    errors_fixed = 0
    errors_float = 0
    for _ in range(frames):
        payload = [int(x) for x in rng.integers(0, 2, k)]
        rnti = int(rng.integers(0, 1 << 16))
        bits = fast_encode(payload, k, e, rnti)
        soft, _ = gen_cases.qpsk_llrs(rng, bits, snr_db)
        fixed = model.decode_fixed(
            model.rate_recover(gen_cases.quantize(soft, scale), k, e), k, e, rnti
        )
        floating = model.decode_float(model.rate_recover_float(list(soft), k, e), k, e, rnti)
        errors_fixed += fixed["status"] != model.STATUS_PASS or fixed["payload"] != payload
        errors_float += floating["status"] != model.STATUS_PASS or floating["payload"] != payload
    return k, e, snr_db, frames, errors_fixed, errors_float


def sweep(pool, points, frames, scale, seed):
    jobs = []
    for index, (k, e, snr_db) in enumerate(points):
        for chunk in range(frames // CHUNK):
            jobs.append((k, e, snr_db, seed * 1000003 + index * 1009 + chunk, CHUNK, scale))
    totals = {}
    for k, e, snr_db, count, fixed, floating in pool.imap_unordered(run_chunk, jobs):
        entry = totals.setdefault((k, e, snr_db), [0, 0, 0])
        entry[0] += count
        entry[1] += fixed
        entry[2] += floating
    return totals


def snr_at_target(curve):
    """Least-squares fit of log10(BLER) against SNR over the points with errors."""
    usable = [(snr, math.log10(bler)) for snr, bler in curve if 0 < bler < 0.3]
    if len(usable) < 2:
        return float("nan")
    slope, offset = np.polyfit([p[0] for p in usable], [p[1] for p in usable], 1)
    if slope >= 0:
        return float("nan")
    return (math.log10(TARGET_BLER) - offset) / slope


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--processes", type=int, default=4)
    parser.add_argument("--pilot-frames", type=int, default=150)
    parser.add_argument("--frames", type=int, default=1800)
    parser.add_argument("--scale", type=float, default=gen_cases.ACCURACY_SCALE)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--config", action="append", help="K,E to run instead of both points")
    args = parser.parse_args()
    configs = CONFIGS
    if args.config:
        configs = tuple(tuple(int(x) for x in item.split(",")) for item in args.config)
    start = time.time()

    with multiprocessing.Pool(args.processes) as pool:
        # pilot sweep to find the waterfall
        pilot_points = [
            (k, e, snr)
            for k, e in configs
            for snr in np.arange(-7.0, -2.4, 0.5)
        ]
        pilot = sweep(pool, pilot_points, args.pilot_frames, args.scale, args.seed)
        centres = {}
        for k, e in configs:
            curve = [(snr, fixed / count) for (kk, ee, snr), (count, fixed, _) in pilot.items() if (kk, ee) == (k, e)]
            centre = snr_at_target(curve)
            centres[(k, e)] = round(centre * 4) / 4 if math.isfinite(centre) else -4.0
            print(f"pilot K={k} E={e}: " + ", ".join(f"{snr:.1f} dB {bler:.3f}" for snr, bler in sorted(curve)))

        # main sweep around the 1% point
        points = [
            (k, e, centres[(k, e)] + offset)
            for k, e in configs
            for offset in (-1.25, -1.0, -0.75, -0.5, -0.25, 0.0, 0.25, 0.5)
        ]
        totals = sweep(pool, points, args.frames, args.scale, args.seed + 1)

    print()
    print("| K | E | Es/N0 (dB) | frames | BLER fixed | BLER float |")
    print("|---|---|---|---|---|---|")
    for (k, e, snr), (count, fixed, floating) in sorted(totals.items()):
        print(f"| {k} | {e} | {snr:.2f} | {count} | {fixed / count:.4f} | {floating / count:.4f} |")
    print()
    for k, e in configs:
        rows = [(snr, v) for (kk, ee, snr), v in totals.items() if (kk, ee) == (k, e)]
        fixed_snr = snr_at_target([(snr, v[1] / v[0]) for snr, v in rows])
        float_snr = snr_at_target([(snr, v[2] / v[0]) for snr, v in rows])
        print(
            f"K={k} E={e}: 1% BLER at {fixed_snr:.2f} dB fixed, {float_snr:.2f} dB float, "
            f"gap {fixed_snr - float_snr:.2f} dB"
        )
    print(f"run time {time.time() - start:.0f} s, LLR scale {args.scale}")


if __name__ == "__main__":
    main()
