#!/usr/bin/env python3
"""Write one set of top-level test vectors.

Puncturing and shortening cases need the sionna encoder, so those sets are
generated offline and committed in dv/tests/cases.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import sop_encoder  # noqa: E402
import sop_model as model  # noqa: E402

LLR_MIN = -32
LLR_MAX = 31
LANES = 8
NOISY_SCALE = 8.0


class CaseWriter:
    def __init__(self, rng):
        self.rng = rng
        self.blocks = []
        self.tag = 0

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    def add(self, desc, beats, note=None):
        outcome = model.candidate(desc, beats)
        lines = []
        if note:
            lines.append(f"# {note}")
        lines.append(f"J {desc:016x}")
        lines.append(f"L {len(beats)}")
        lines.extend(f"{beat:016x}" for beat in beats)
        lines.append(f"X {outcome['header']:016x} {len(outcome['beats'])}")
        lines.extend(f"{beat:016x}" for beat in outcome["beats"])
        self.blocks.append("\n".join(lines))
        return outcome

    def text(self):
        return "\n\n".join(self.blocks) + "\n"


def random_rnti(rng):
    return int(rng.integers(0, 1 << 16))


def random_payload(rng, k):
    return [int(x) for x in rng.integers(0, 2, k)]


def noiseless_llrs(rng, bits):
    magnitude = rng.integers(1, LLR_MAX + 1, len(bits))
    return [int(m) if b == 0 else -int(m) for m, b in zip(magnitude, bits)]


def qpsk_llrs(rng, bits, snr_db, scale=NOISY_SCALE):
    """Received QPSK soft bits, scaled so that a noiseless bit has magnitude scale."""
    count = len(bits)
    padded = list(bits) + [0] * (count % 2)
    symbols = (1 - 2 * np.asarray(padded, float)).reshape(-1, 2)
    sigma = math.sqrt(0.5 * 10 ** (-snr_db / 10))
    received = symbols / math.sqrt(2) + sigma * rng.standard_normal(symbols.shape)
    soft = received.reshape(-1)[:count] * math.sqrt(2)
    return soft, sigma


def quantize(soft, scale=NOISY_SCALE):
    return [int(x) for x in np.clip(np.rint(np.asarray(soft) * scale), LLR_MIN, LLR_MAX)]


def pack_beats(rng, llrs):
    """Pack soft bits eight to a beat, with random upper bits and padding lanes."""
    beats = []
    for start in range(0, len(llrs), LANES):
        word = 0
        for lane in range(LANES):
            index = start + lane
            if index < len(llrs):
                byte = (llrs[index] & 0x3F) | int(rng.integers(0, 4)) << 6
            else:
                byte = int(rng.integers(0, 256))
            word |= byte << (8 * lane)
        beats.append(word)
    return beats


def noiseless_case(writer, k, e, rnti=None, note=None):
    rng = writer.rng
    rnti = random_rnti(rng) if rnti is None else rnti
    payload = random_payload(rng, k)
    bits = sop_encoder.encode(payload, k, e, rnti)
    beats = pack_beats(rng, noiseless_llrs(rng, bits))
    desc = model.make_descriptor(k, e, rnti, writer.next_tag())
    outcome = writer.add(desc, beats, note)
    if outcome["status"] != model.STATUS_PASS or outcome["payload"] != payload:
        raise RuntimeError(f"noiseless K={k} E={e} does not decode")
    return outcome


def noisy_case(writer, k, e, snr_db, rnti=None, note=None, scale=NOISY_SCALE):
    rng = writer.rng
    rnti = random_rnti(rng) if rnti is None else rnti
    payload = random_payload(rng, k)
    bits = sop_encoder.encode(payload, k, e, rnti)
    soft, _ = qpsk_llrs(rng, bits, snr_db)
    beats = pack_beats(rng, quantize(soft, scale))
    desc = model.make_descriptor(k, e, rnti, writer.next_tag())
    return writer.add(desc, beats, note)


def boundary_pairs():
    """(K, E) pairs at the edges of every code length and mode."""
    pairs = set()
    for k in (1, 12, 40, 100, 140):
        kc = k + model.CRC_LEN
        edge = -(-16 * kc // 7)
        candidates = {kc, kc + 1, edge - 1, edge, model.E_MAX}
        for n_log in range(model.N_LOG_MIN, model.N_LOG_MAX + 1):
            n = 1 << n_log
            candidates.update((n - 1, n, n + 1))
        for e in candidates:
            if model.descriptor_ok(k, e):
                pairs.add((k, e))
    return sorted(pairs)


def set_noiseless(writer):
    covered = set()
    for k, e in boundary_pairs():
        n_log, mode = model.code_params(k, e)
        covered.add((n_log, mode))
        noiseless_case(writer, k, e, note=f"N={1 << n_log} {mode} K={k} E={e}")
    for _ in range(20):
        k = int(writer.rng.integers(1, model.K_MAX + 1))
        e = int(writer.rng.integers(k + model.CRC_LEN, model.E_MAX + 1))
        n_log, mode = model.code_params(k, e)
        noiseless_case(writer, k, e, note=f"N={1 << n_log} {mode} K={k} E={e}")


def set_noisy(writer):
    rng = writer.rng
    for _ in range(40):
        k = int(rng.integers(1, model.K_MAX + 1))
        e = int(rng.integers(k + model.CRC_LEN, min(model.E_MAX, 8 * (k + 24)) + 1))
        rate = (k + model.CRC_LEN) / e
        snr_db = 10 * math.log10(rate) + 2.0 + float(rng.uniform(-2.0, 3.0))
        n_log, mode = model.code_params(k, e)
        noisy_case(writer, k, e, snr_db, note=f"N={1 << n_log} {mode} K={k} E={e} SNR={snr_db:.2f} dB")


def good_case(writer):
    rng = writer.rng
    k = int(rng.integers(1, model.K_MAX + 1))
    e = int(rng.integers(k + model.CRC_LEN, min(model.E_MAX, 4 * (k + 24)) + 1))
    noiseless_case(writer, k, e, note=f"good K={k} E={e}")


def set_errors(writer):
    rng = writer.rng

    def bad(k, e, beat_count, note):
        desc = model.make_descriptor(k, e, random_rnti(rng), writer.next_tag(), int(rng.integers(0, 256)))
        llrs = [int(x) for x in rng.integers(LLR_MIN, LLR_MAX + 1, LANES * beat_count)]
        writer.add(desc, pack_beats(rng, llrs), note)

    good_case(writer)
    bad(0, 100, 13, "K = 0")
    good_case(writer)
    bad(141, 400, 50, "K = 141")
    bad(255, 300, 2, "K = 255, packet length unrelated to E")
    good_case(writer)
    bad(40, 63, 8, "E = K + 23")
    bad(1, 2049, 257, "E = 2049")
    bad(10, 0xFFFF, 3, "E = 65535, short dropped packet")
    good_case(writer)
    bad(20, 0, 0, "E = 0 has no packet")
    bad(0, 0, 0, "K = 0, E = 0 has no packet")
    good_case(writer)

    for short, note in ((True, "short packet"), (False, "long packet")):
        for k, e in ((30, 60), (140, 2048), (5, 129), (64, 200)):
            beat_count = (e + 7) // 8
            count = beat_count - 1 if short else beat_count + 1 + int(rng.integers(0, 3))
            desc = model.make_descriptor(k, e, random_rnti(rng), writer.next_tag())
            llrs = [int(x) for x in rng.integers(LLR_MIN, LLR_MAX + 1, LANES * count)]
            writer.add(desc, pack_beats(rng, llrs), f"{note} K={k} E={e}")
            good_case(writer)
    desc = model.make_descriptor(50, 300, random_rnti(rng), writer.next_tag())
    writer.add(desc, pack_beats(rng, [1] * LANES), "single-beat packet")
    good_case(writer)


def set_wrong_rnti(writer):
    rng = writer.rng
    for k, e in ((1, 40), (12, 64), (40, 432), (40, 600), (100, 300), (140, 1728), (140, 257), (64, 140)):
        rnti = random_rnti(rng)
        payload = random_payload(rng, k)
        bits = sop_encoder.encode(payload, k, e, rnti)
        beats = pack_beats(rng, noiseless_llrs(rng, bits))
        for flip in (1 << int(rng.integers(0, 16)), random_rnti(rng) | 1):
            desc = model.make_descriptor(k, e, rnti ^ flip, writer.next_tag())
            outcome = writer.add(desc, beats, f"K={k} E={e} RNTI {rnti:04x} sent as {rnti ^ flip:04x}")
            if outcome["status"] == model.STATUS_PASS and outcome["payload"] == payload:
                raise RuntimeError("wrong RNTI passed with the sent payload")


def first_crc_leaf(k, e):
    return next(i for i, (kind, _) in enumerate(model.leaf_types(k, e)) if kind == "crc")


def set_early_first_crc(writer):
    rng = writer.rng
    found = 0
    for _ in range(4000):
        k = int(rng.integers(1, model.K_MAX + 1))
        e = int(rng.integers(k + model.CRC_LEN, min(model.E_MAX, 2 * (k + 24)) + 1))
        llrs = [int(x) for x in rng.integers(LLR_MIN, LLR_MAX + 1, e)]
        rnti = random_rnti(rng)
        decoded = model.decode_fixed(model.rate_recover(llrs, k, e), k, e, rnti)
        if decoded["status"] == model.STATUS_EARLY_STOP and decoded["leaf"] == first_crc_leaf(k, e):
            desc = model.make_descriptor(k, e, rnti, writer.next_tag())
            writer.add(desc, pack_beats(rng, llrs), f"killed at the first CRC leaf {decoded['leaf']}")
            good_case(writer)
            found += 1
            if found == 6:
                return
    raise RuntimeError("no early stop at the first CRC leaf found")


def set_equal_metrics(writer):
    rng = writer.rng

    # two valid codewords with zero soft bits where they differ
    found = 0
    for _ in range(200):
        k = int(rng.integers(2, 41))
        e = int(rng.choice([k + model.CRC_LEN + 8, 200, 400, 600, 1024, 2048]))
        if not model.descriptor_ok(k, e):
            continue
        rnti = random_rnti(rng)
        first = random_payload(rng, k)
        second = list(first)
        second[int(rng.integers(0, k))] ^= 1
        sent = sop_encoder.encode(first, k, e, rnti)
        other = sop_encoder.encode(second, k, e, rnti)
        llrs = [0 if a != b else (31 if a == 0 else -31) for a, b in zip(sent, other)]
        decoded = model.decode_fixed(model.rate_recover(llrs, k, e), k, e, rnti)
        if decoded["status"] != model.STATUS_PASS:
            continue
        ties = [p for p in decoded["passing"] if p[0] == decoded["metric"]]
        if len(ties) < 2:
            continue
        n_log, mode = model.code_params(k, e)
        desc = model.make_descriptor(k, e, rnti, writer.next_tag())
        note = f"N={1 << n_log} {mode} K={k} E={e}, {len(ties)} passing paths at metric {decoded['metric']}"
        writer.add(desc, pack_beats(rng, llrs), note)
        found += 1
        if found == 8:
            break
    if found < 8:
        raise RuntimeError("too few equal-metric cases found")

    # strong noisy repetition until the winner saturates
    found = 0
    for _ in range(2000):
        k = int(rng.integers(1, 41))
        e = int(rng.choice([1500, 2048]))
        rnti = random_rnti(rng)
        payload = random_payload(rng, k)
        soft, _ = qpsk_llrs(rng, sop_encoder.encode(payload, k, e, rnti), float(rng.uniform(-14, -8)))
        llrs = quantize(soft, float(rng.uniform(12, 40)))
        decoded = model.decode_fixed(model.rate_recover(llrs, k, e), k, e, rnti)
        if decoded["status"] != model.STATUS_PASS or decoded["metric"] != model.METRIC_MAX:
            continue
        desc = model.make_descriptor(k, e, rnti, writer.next_tag())
        writer.add(desc, pack_beats(rng, llrs), f"K={k} E={e}, winner saturated at 4095")
        found += 1
        if found == 4:
            break
    if found < 4:
        raise RuntimeError("too few saturated winners found")

    # losing paths saturate behind a clean winner
    for k in (1, 4):
        noiseless_case(writer, k, model.E_MAX, note=f"K={k} E=2048 losing paths saturate")


def set_n32_after_n512(writer):
    for _ in range(3):
        noiseless_case(writer, 140, 1728, note="N=512 K=140")
        noiseless_case(writer, 1, 32, note="N=32 K=1")
    noiseless_case(writer, 140, 257, note="N=512 K=140 shortening")
    noiseless_case(writer, 1, 25, note="N=32 K=1 shortening")


def set_latency(writer):
    for e in (257, 300, 400, 512, 1000, 1728, 2048):
        n_log, mode = model.code_params(140, e)
        noiseless_case(writer, 140, e, note=f"N={1 << n_log} {mode} K=140 E={e}")


def set_throughput(writer):
    for _ in range(48):
        e = int(writer.rng.integers(257, model.E_MAX + 1))
        noiseless_case(writer, 140, e, note=f"K=140 E={e}")


# the two accuracy points near 1% block error rate, with the demapper scale of the accuracy runs
ACCURACY_POINTS = ((40, 432, -4.0), (140, 1728, -6.0))
ACCURACY_SCALE = 3.0
ACCURACY_FRAMES = 200


def set_accuracy(writer):
    for k, e, snr_db in ACCURACY_POINTS:
        for _ in range(ACCURACY_FRAMES):
            noisy_case(writer, k, e, snr_db, note=f"K={k} E={e} SNR={snr_db:.2f} dB", scale=ACCURACY_SCALE)


SETS = {
    "noiseless": set_noiseless,
    "noisy": set_noisy,
    "errors": set_errors,
    "wrong_rnti": set_wrong_rnti,
    "early_first_crc": set_early_first_crc,
    "equal_metrics": set_equal_metrics,
    "n32_after_n512": set_n32_after_n512,
    "latency": set_latency,
    "throughput": set_throughput,
    "accuracy": set_accuracy,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--set", required=True, choices=sorted(SETS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    writer = CaseWriter(np.random.default_rng(args.seed))
    SETS[args.set](writer)
    header = f"# set {args.set}, seed {args.seed}, {len(writer.blocks)} candidates\n\n"
    Path(args.out).write_text(header + writer.text())


if __name__ == "__main__":
    main()
