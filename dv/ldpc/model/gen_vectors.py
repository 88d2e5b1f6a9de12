#!/usr/bin/env python3
"""Vector file of one top-level test from a case definition.

A case definition holds one statement per line, and # starts a comment:

    cb KEY=VALUE ...     one CB, or count=N CBs with fresh data each
    sync                 wait for every result so far, then check the HARQ words written so far
    repeat N ... end     the enclosed lines N times

Keys of a cb line, with their defaults:

    bg          1 or 2 (required)
    z           lifting size (required)
    kp          K' (K, so no fillers)
    crc         none, 16, 24A or 24B (none)
    qm          2, 4, 6 or 8 (2)
    e           E (Ncb less the fillers, rounded down to a multiple of Qm)
    rv          0 to 3 (0)
    ncb         Ncb (N)
    layers      layer count (46 for BG1, 42 for BG2)
    iter        iteration limit (8)
    region      HARQ word address (0); the n-th CB of the line uses
                region + (n * region_step) mod region_wrap
    region_step, region_wrap (0, 8192)
    mode        new or combine (new)
    llr         noiseless (+8 for a 0 bit, -8 for a 1 bit), snr:DB (AWGN at Es/N0 = DB
                through the testbench demapper), random (uniform in [-32, 31]) or
                saturate (mixed signs of magnitude 28 to 32) (noiseless)
    data        new, same to send the payload of the CB before, or a name; the first CB
                with a name draws its payload and later CBs with that name send it (new)
    tlast       early:B or late:B moves TLAST B beats before or after its place
    tag         first tag of the line (the CB's position in the file)
    expect      pass, fail, nostop (fail after the iteration limit), bad or length;
                the generator stops with an error when the model disagrees

A descriptor that the specification rejects, including Z above --lanes, is
kept and expects a bad-descriptor result. Fields that do not fit their
descriptor bits are refused.
"""

import argparse
import shlex
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ldpc_channel as channel  # noqa: E402
import ldpc_encode as encode  # noqa: E402
import ldpc_model as model  # noqa: E402

CRC_CODES = {"none": 0, "16": 1, "24A": 2, "24B": 3}
MODES = {"new": model.MODE_NEW, "combine": model.MODE_COMBINE}
EXPECT = {"pass": model.STATUS_PASS, "fail": model.STATUS_FAIL, "nostop": model.STATUS_FAIL, "bad": model.STATUS_BAD, "length": model.STATUS_LENGTH}
KEYS = {"bg", "z", "kp", "crc", "qm", "e", "rv", "ncb", "layers", "iter", "region", "region_step", "region_wrap", "mode", "llr", "data", "tlast", "tag", "expect", "count"}
VALUES_PER_LINE = 64


def parse(path):
    """Statements of a case file with repeat blocks expanded, as (line number, kind, fields)."""
    statements = []
    stack = [(0, statements)]
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        words = shlex.split(raw, comments=True)
        if not words:
            continue
        kind, rest = words[0], words[1:]
        if kind == "repeat":
            stack.append((int(rest[0]), []))
        elif kind == "end":
            if len(stack) == 1:
                raise ValueError(f"{path}:{number}: end without repeat")
            times, body = stack.pop()
            stack[-1][1].extend(body * times)
        elif kind in ("cb", "sync"):
            fields = dict(word.split("=", 1) for word in rest)
            unknown = set(fields) - KEYS
            if unknown:
                raise ValueError(f"{path}:{number}: unknown keys {sorted(unknown)}")
            stack[-1][1].append((number, kind, fields))
        else:
            raise ValueError(f"{path}:{number}: unknown statement {kind}")
    if len(stack) != 1:
        raise ValueError(f"{path}: repeat without end")
    return statements


def make_descriptor(fields, tag, occurrence):
    bg = int(fields["bg"])
    z = int(fields["z"])
    kb = model.INFO_COLS[bg]
    kp = int(fields.get("kp", kb * z))
    ncb = int(fields.get("ncb", model.CODE_COLS[bg] * z))
    qm = int(fields.get("qm", 2))
    if "e" in fields:
        e = int(fields["e"])
    else:
        fillers = max(kb * z - 2 * z - max(kp - 2 * z, 0), 0)
        e = (ncb - fillers) // qm * qm
    step = int(fields.get("region_step", 0))
    wrap = int(fields.get("region_wrap", model.HARQ_WORDS))
    desc = model.Descriptor(
        tag=tag,
        bg=bg,
        z=z,
        kp=kp,
        crc=CRC_CODES[fields.get("crc", "none")],
        qm=qm,
        e=e,
        rv=int(fields.get("rv", 0)),
        ncb=ncb,
        layers=int(fields.get("layers", model.LAYERS_MAX[bg])),
        iter_max=int(fields.get("iter", 8)),
        region=int(fields.get("region", 0)) + (occurrence * step) % wrap,
        mode=MODES[fields.get("mode", "new")],
    )
    desc.job_beats()
    return desc


class Entry:
    """One CB of the case while its vectors are built."""

    def __init__(self, number, fields, desc, rng):
        self.number = number
        self.fields = fields
        self.desc = desc
        self.rng = rng
        self.kind = fields.get("llr", "noiseless")
        self.payload = None
        self.codeword = None


def needs_code(entry, lanes):
    coded = entry.kind == "noiseless" or entry.kind.startswith("snr:")
    return coded and not model.reject_reasons(entry.desc, lanes)


def encode_entries(entries):
    """Codewords of every coded CB, encoded in batches of one code."""
    groups = {}
    for entry in entries:
        desc = entry.desc
        groups.setdefault((desc.bg, desc.z, desc.kp, desc.crc), {})[id(entry.payload)] = entry.payload
    codewords = {}
    for (bg, z, kp, crc), payloads in groups.items():
        keys = list(payloads)
        for start in range(0, len(keys), 64):
            chunk = keys[start : start + 64]
            words = encode.encode_cbs([payloads[key] for key in chunk], bg, z, kp, crc)
            for column, key in enumerate(chunk):
                codewords[(bg, z, kp, crc, key)] = words[:, column]
    for entry in entries:
        desc = entry.desc
        entry.codeword = codewords[(desc.bg, desc.z, desc.kp, desc.crc, id(entry.payload))]


def soft_bits(entry):
    """Soft bits of a CB's packet."""
    desc, rng, kind = entry.desc, entry.rng, entry.kind
    if entry.codeword is None:
        if kind == "saturate":
            return np.clip(rng.choice([-1, 1], desc.e) * rng.integers(28, 33, desc.e), -32, 31)
        return rng.integers(-32, 32, desc.e)

    if desc.ncb == model.CODE_COLS[desc.bg] * desc.z:
        bits = encode.rate_match(entry.codeword, desc.e, desc.rv, desc.qm)
    else:
        # py3gpp rate matching has no Ncb, so limited buffers use the model's positions
        bits = entry.codeword[model.soft_positions(desc)]
    if kind == "noiseless":
        return encode.noiseless_llrs(bits)
    received, n0 = channel.awgn(rng, channel.modulate(bits, desc.qm), float(kind[4:]))
    return channel.quantize(channel.demap(received, desc.qm, n0), channel.LLR_SCALE[desc.qm])


def packet_beats(desc, fields):
    if desc.e == 0:
        return 0
    beats = -(-desc.e // 8)
    tlast = fields.get("tlast")
    if tlast:
        where, moved = tlast.split(":")
        beats += int(moved) if where == "late" else -int(moved)
        if beats < 1:
            raise ValueError("early TLAST before the first beat")
    return beats


def harq_lines(harq):
    return [f"H {address} {model.Harq.word_hex(harq.values[address])}" for address in np.flatnonzero(harq.defined)]


def generate(case, lanes, seed):
    statements = parse(case)
    entries = []
    syncs = []
    occurrences = {}
    payload = None
    named = {}
    for number, kind, fields in statements:
        if kind == "sync":
            syncs.append(len(entries))
            continue
        for _ in range(int(fields.get("count", 1))):
            occurrence = occurrences.get(number, 0)
            occurrences[number] = occurrence + 1
            tag = int(fields["tag"]) + occurrence if "tag" in fields else len(entries)
            entry = Entry(number, fields, make_descriptor(fields, tag, occurrence), np.random.default_rng([seed, len(entries)]))
            if entry.kind not in ("noiseless", "random", "saturate") and not entry.kind.startswith("snr:"):
                raise ValueError(f"{case}:{number}: unknown llr {entry.kind}")
            if needs_code(entry, lanes):
                data = fields.get("data", "new")
                bits = entry.desc.kp - model.CRC_LENGTHS[entry.desc.crc]
                if data in named:
                    payload = named[data]
                    if len(payload) != bits:
                        raise ValueError(f"{case}:{number}: payload {data} has {len(payload)} bits, the CB takes {bits}")
                elif data != "same" or payload is None:
                    payload = entry.rng.integers(0, 2, bits)
                    if data not in ("new", "same"):
                        named[data] = payload
                entry.payload = payload
            entries.append(entry)

    coded = [entry for entry in entries if entry.payload is not None]
    encode_entries(coded)
    transactions = [(entry.desc, np.asarray(soft_bits(entry), dtype=np.int64), packet_beats(entry.desc, entry.fields)) for entry in entries]

    # the model runs up to each sync point so that the HARQ words can be read there
    harq = model.Harq()
    results = []
    checks = []
    start = 0
    for bound in sorted(set(syncs + [len(transactions)])):
        part, harq = model.run_stream(transactions[start:bound], harq, lanes)
        results.extend(part)
        checks.append((bound, harq_lines(harq)))
        start = bound

    wrong = 0
    for entry, result in zip(entries, results):
        expect, desc = entry.fields.get("expect"), entry.desc
        if expect and (EXPECT[expect] != result.status or (expect == "nostop" and result.iterations != desc.iter_max)):
            raise ValueError(f"{case}:{entry.number}: CB {desc.tag} expects {expect}, model gives status {result.status} after {result.iterations} iterations")
        if result.status == model.STATUS_PASS and entry.payload is not None and not np.array_equal(result.payload, entry.payload):
            wrong += 1
    return transactions, results, checks, wrong


def write(out, case, lanes, seed, transactions, results, checks):
    lines = [f"# {Path(case).name}, seed {seed}, lanes {lanes}, {len(transactions)} CBs"]
    checks = list(checks)
    for index, ((desc, soft, beats), result) in enumerate(zip(transactions, results)):
        while checks and checks[0][0] == index:
            lines.append("S")
            lines.extend(checks.pop(0)[1])
        f = desc.fields()
        lines.append("D " + " ".join(str(f[name]) for name in ("tag", "bg", "z", "kp", "crc", "qm", "e", "rv", "ncb", "layers", "iter_max", "region", "mode")))
        if beats:
            lines.append(f"B {beats}")
            for start in range(0, len(soft), VALUES_PER_LINE):
                lines.append("L " + " ".join(map(str, soft[start : start + VALUES_PER_LINE].tolist())))
        words = " ".join(f"{word:016x}" for word in result.words())
        lines.append(f"R {result.status} {result.iterations} {result.length} {words}".rstrip())
    lines.append("S")
    lines.extend(checks[-1][1])
    Path(out).parent.mkdir(parents=True, exist_ok=True)
    Path(out).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, default=384, help="LANES of the build, a larger Z is a bad descriptor")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    transactions, results, checks, wrong = generate(args.case, args.lanes, args.seed)
    write(args.out, args.case, args.lanes, args.seed, transactions, results, checks)
    counts = np.bincount([r.status for r in results], minlength=4)
    print(
        f"{args.out}: {len(results)} CBs, {counts[0]} pass, {counts[1]} fail, {counts[2]} bad, {counts[3]} length, "
        f"{wrong} pass with a wrong payload, {time.time() - started:.1f} s"
    )


if __name__ == "__main__":
    main()
