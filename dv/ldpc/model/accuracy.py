#!/usr/bin/env python3
"""Block error rate of the fixed-point model against the floating-point model.

Every frame is decoded by the fixed-point model at MSG_W = 5 and 6 and by the
floating-point model, so the three see the same noise. The fixed-point models
take the max-log LLRs times a scale per Qm, rounded and saturated to 6 bits,
and the floating-point model takes them as they are. The SNR is Es/N0 of
unit-energy symbols. The SNR at 1% block error rate comes from a straight-line
fit of log10(BLER) over the grid points around it, and the run fails when the
model's own MSG_W loses more than 0.25 dB at a point.
"""

import argparse
import math
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np
from py3gpp.nrLDPCEncode import nrLDPCEncode

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ldpc_channel as channel  # noqa: E402
import ldpc_encode as encode  # noqa: E402
import ldpc_model as model  # noqa: E402

TARGET_BLER = 0.01
MSG_WIDTHS = (5, 6)

# transmissions are (E, RV) pairs combined in one region at the same SNR
POINTS = {
    "A1": dict(bg=1, z=384, kp=8448, crc=3, qm=2, layers=46, transmissions=((25344, 0),)),
    "A2": dict(bg=2, z=104, kp=1040, crc=1, qm=4, layers=42, transmissions=((2080, 0),)),
    "A3": dict(bg=1, z=384, kp=8448, crc=3, qm=8, layers=38, transmissions=((9392, 0), (9392, 2))),
}
GRIDS = {
    "A1": (-0.3, -0.2, -0.1, 0.0, 0.1, 0.2),
    "A2": (7.2, 7.35, 7.5, 7.65, 7.8, 7.95),
    "A3": (14.9, 15.1, 15.3, 15.5, 15.7, 15.9),
}
FRAMES = {"A1": 960, "A2": 2880, "A3": 960}
CHUNKS = {"A1": 24, "A2": 96, "A3": 24}

# demapper scales per Qm that did best for MSG_W = 5 in sweeps from 1.5 to 8, for the comparison
MSG_W5_SCALES = {2: 2.5, 4: 3.5, 6: 3.0, 8: 2.5}
ITER_MAX = 8


def descriptor(point, e, rv, mode):
    spec = POINTS[point]
    return model.Descriptor(
        tag=0,
        bg=spec["bg"],
        z=spec["z"],
        kp=spec["kp"],
        crc=spec["crc"],
        qm=spec["qm"],
        e=e,
        rv=rv,
        ncb=model.CODE_COLS[spec["bg"]] * spec["z"],
        layers=spec["layers"],
        iter_max=ITER_MAX,
        region=0,
        mode=mode,
    )


def run_chunk(job):
    point, snr_db, seed, frames, scales = job
    spec = POINTS[point]
    rng = np.random.default_rng(seed)
    length = spec["kp"] - model.CRC_LENGTHS[spec["crc"]]
    payload = rng.integers(0, 2, (frames, length), dtype=np.int64)
    crc = model.crc_remainder(payload, spec["crc"])
    k = model.INFO_COLS[spec["bg"]] * spec["z"]
    block = np.full((frames, k), -1)
    block[:, : spec["kp"]] = np.concatenate([payload, crc], axis=1)
    codewords = nrLDPCEncode(block.T.astype(float), spec["bg"]).T

    first = descriptor(point, *spec["transmissions"][0], model.MODE_NEW)
    size = -(-first.ncb // first.z) * first.z
    fixed = {scale: np.zeros((frames, size), dtype=np.int16) for _, scale in scales}
    floating = np.zeros((frames, size))
    for index, (e, rv) in enumerate(spec["transmissions"]):
        desc = descriptor(point, e, rv, model.MODE_NEW if index == 0 else model.MODE_COMBINE)
        bits = np.stack([encode.rate_match(word, e, rv, spec["qm"]) for word in codewords])
        received, n0 = channel.awgn(rng, channel.modulate(bits, spec["qm"]), snr_db)
        llrs = channel.demap(received, spec["qm"], n0)
        for scale in fixed:
            fixed[scale] = model.combine(fixed[scale], channel.quantize(llrs, scale), desc)
        floating = model.combine(floating, llrs, desc, saturate=False)

    counts = {}
    runs = [(decoder_name(msg_w, scale), msg_w, fixed[scale]) for msg_w, scale in scales]
    for name, msg_w, values in runs + [("float", None, floating)]:
        status, iterations, decoded = model.decode_cb(values, desc, msg_w)
        errors = (status != model.STATUS_PASS) | (decoded != payload).any(axis=1)
        counts[name] = (int(errors.sum()), int(iterations.sum()))
    return point, snr_db, frames, counts


def decoder_name(msg_w, scale):
    return f"fixed{msg_w}@{scale:g}"


def snr_at_target(rows):
    """SNR where the fitted log10(BLER) crosses the target, from points with 3 or more errors."""
    fit = [(snr, errors / frames, errors) for snr, frames, errors in rows if errors >= 3 and errors / frames <= 0.5]
    if len(fit) < 2:
        return math.nan
    above = [row for row in fit if row[1] >= TARGET_BLER]
    below = [row for row in fit if row[1] < TARGET_BLER]
    if not above or not below:
        return math.nan
    near = sorted(above, key=lambda row: row[0])[-2:] + sorted(below, key=lambda row: row[0])[:2]
    snr = np.array([row[0] for row in near])
    log_bler = np.log10([row[1] for row in near])
    weight = np.sqrt([row[2] for row in near])
    slope, offset = np.polyfit(snr, log_bler, 1, w=weight)
    return (math.log10(TARGET_BLER) - offset) / slope


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--point", action="append", choices=sorted(POINTS), help="repeat for several, all by default")
    parser.add_argument("--frames", type=int, help="frames per SNR instead of the default of the point")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--scale", type=float, nargs="+", help="demapper LLR scales instead of the one for the point's Qm")
    parser.add_argument("--snr", type=float, nargs="+", help="SNR grid in dB instead of the default")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    points = args.point or sorted(POINTS)

    jobs = []
    scales = {}
    for point in points:
        qm = POINTS[point]["qm"]
        if args.scale:
            scales[point] = tuple((msg_w, scale) for scale in args.scale for msg_w in MSG_WIDTHS)
        else:
            scales[point] = ((5, MSG_W5_SCALES[qm]), (6, channel.LLR_SCALE[qm]))
        frames = args.frames or FRAMES[point]
        for snr_index, snr in enumerate(args.snr or GRIDS[point]):
            chunk = CHUNKS[point]
            for start in range(0, frames, chunk):
                seed = np.random.SeedSequence((args.seed, int(point[1:]), snr_index, start)).generate_state(1)[0]
                jobs.append((point, snr, seed, min(chunk, frames - start), scales[point]))

    started = time.time()
    totals = {}
    with multiprocessing.Pool(args.processes) as pool:
        for point, snr, frames, counts in pool.imap_unordered(run_chunk, jobs):
            entry = totals.setdefault((point, snr), {"frames": 0})
            entry["frames"] += frames
            for name, (errors, iterations) in counts.items():
                old = entry.get(name, (0, 0))
                entry[name] = (old[0] + errors, old[1] + iterations)

    print(f"iteration limit {ITER_MAX}, MSG_W of the model {model.MSG_W}")
    failed = False
    for point in points:
        names = [decoder_name(msg_w, scale) for msg_w, scale in scales[point]] + ["float"]
        snrs = sorted(snr for name, snr in totals if name == point)
        print(f"\n{point}: {POINTS[point]}")
        print("  errors and mean iterations per SNR (dB), fixedW@S is MSG_W = W with LLR scale S")
        print("  SNR dB   frames" + "".join(f"{name:>20}" for name in names))
        for snr in snrs:
            entry = totals[(point, snr)]
            cells = [f"{entry[name][0]:6d} {entry[name][1] / entry['frames']:5.2f} it" for name in names]
            print(f"  {snr:6.2f} {entry['frames']:8d}" + "".join(f"{cell:>20}" for cell in cells))
        at_target = {}
        for name in names:
            rows = [(snr, totals[(point, snr)]["frames"], totals[(point, snr)][name][0]) for snr in snrs]
            at_target[name] = snr_at_target(rows)
        print(f"  float: {at_target['float']:.3f} dB at 1% BLER")
        for name in names[:-1]:
            loss = at_target[name] - at_target["float"]
            print(f"  {name}: {at_target[name]:.3f} dB at 1% BLER, loss {loss:+.3f} dB")
            if name.startswith(f"fixed{model.MSG_W}"):
                failed |= not loss <= 0.25
    print(f"\nrun time {time.time() - started:.0f} s with {args.processes} processes")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
