#!/usr/bin/env python3
"""Random case definition for gen_vectors.py, drawn from a seed.

The draw follows which HARQ words the model holds as defined, so that no
combine reads a region that a length error left undefined.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ldpc_model as model  # noqa: E402

CRC_NAMES = ("none", "16", "24A", "24B")
QMS = (2, 4, 6, 8)
REJECTIONS = (
    "z_size",
    "z_lanes",
    "kp_large",
    "kp_small",
    "qm",
    "e_zero",
    "e_odd",
    "e_large",
    "ncb_small",
    "ncb_large",
    "ncb_short",
    "layers_small",
    "layers_large",
    "iter",
    "region",
)


class Process:
    """One HARQ process: a code, its region and the payload that every transmission sends."""

    def __init__(self, name, bg, z, kp, crc, ncb, layers, region):
        self.name = name
        self.bg = bg
        self.z = z
        self.kp = kp
        self.crc = crc
        self.ncb = ncb
        self.layers = layers
        self.region = region
        self.code = model.derive(self.descriptor(qm=2, e=2, rv=0, iter_max=1, mode=model.MODE_NEW))

    def descriptor(self, qm, e, rv, iter_max, mode):
        return model.Descriptor(0, self.bg, self.z, self.kp, self.crc, qm, e, rv, self.ncb, self.layers, iter_max, self.region, mode)

    def words(self):
        return range(self.region, self.region + self.code.region_words)


class Draw:
    def __init__(self, seed, lanes):
        self.rng = np.random.default_rng([seed, 0x50AF])
        self.lanes = lanes
        self.sizes = [z for z in model.lifting_sizes() if z <= lanes]
        self.defined = np.zeros(model.HARQ_WORDS, dtype=bool)
        self.processes = []
        self.lines = []
        self.names = 0
        self.last_words = None

    def pick(self, values, weights=None):
        if weights is not None:
            weights = np.asarray(weights, dtype=float)
            weights = weights / weights.sum()
        return values[int(self.rng.choice(len(values), p=weights))]

    def between(self, low, high):
        return int(self.rng.integers(low, high + 1))

    # code parameters

    def lifting_size(self):
        if self.rng.random() < 0.3:
            return self.pick([z for z in self.sizes if z <= 8])
        return self.pick(self.sizes)

    def new_process(self):
        bg = self.between(1, 2)
        z = self.lifting_size()
        kb = model.INFO_COLS[bg]
        k = kb * z
        crc = self.pick([code for code in range(4) if model.CRC_LENGTHS[code] < k])
        crc_length = model.CRC_LENGTHS[crc]
        kp = k if self.rng.random() < 0.4 else self.between(crc_length + 1, k)
        n = model.CODE_COLS[bg] * z
        fill_end = k - 2 * z
        fillers = fill_end - max(kp - 2 * z, 0)
        low = max(fill_end + 1, fillers + 32)
        if low > n:
            return None
        if self.rng.random() < 0.55:
            ncb = n
        elif self.rng.random() < 0.5:
            ncb = self.pick([c * z for c in range(-(-low // z), n // z + 1)])
        else:
            ncb = self.between(low, n)
        layers = self.pick([4, self.between(4, model.LAYERS_MAX[bg]), model.LAYERS_MAX[bg]], [1, 2, 2])
        self.names += 1
        process = Process(f"p{self.names}", bg, z, kp, crc, ncb, layers, 0)
        process.region = self.region(process.code.region_words)
        return process

    def region(self, words):
        # half of the regions land on the last CB's words, to hold the combine behind its load
        if self.last_words is not None and self.rng.random() < 0.5:
            first, count = self.last_words
            start = first + self.between(-words + 1, count - 1)
            return min(max(start, 0), model.HARQ_WORDS - words)
        return self.between(0, model.HARQ_WORDS - words)

    def iterations(self):
        return self.pick([1, self.between(2, 12), self.between(13, 63), 63], [1, 6, 2, 1])

    def transmission(self, process):
        qm = self.pick(QMS)
        free = process.ncb - process.code.fillers
        share = self.rng.uniform(0.25, 1.6) if self.rng.random() < 0.9 else self.rng.uniform(1.6, 3.5)
        e = qm * max(1, int(free * share) // qm)
        if (e // qm) % 32 == 0:
            e += qm
        return qm, min(e, model.E_MAX // qm * qm)

    def llr(self, process, qm, e):
        kind = self.pick(["snr", "noiseless", "random", "saturate"], [14, 3, 1, 1])
        if kind != "snr":
            return kind
        rate = min(process.kp / e, 0.95)
        threshold = 10 * math.log10(2 ** (rate * qm) - 1)
        return f"snr:{threshold + self.rng.uniform(-3, 5):.1f}"

    # statements

    def emit(self, fields):
        self.lines.append("cb " + " ".join(f"{key}={value}" for key, value in fields.items()))

    def fields(self, process, qm, e, rv, iter_max, mode, llr):
        fields = {
            "bg": process.bg,
            "z": process.z,
            "kp": process.kp,
            "crc": CRC_NAMES[process.crc],
            "qm": qm,
            "e": e,
            "rv": rv,
            "ncb": process.ncb,
            "layers": process.layers,
            "iter": iter_max,
            "region": process.region,
            "mode": "new" if mode == model.MODE_NEW else "combine",
            "llr": llr,
        }
        if llr == "noiseless" or llr.startswith("snr:"):
            fields["data"] = process.name
        return fields

    def send(self, process, mode):
        qm, e = self.transmission(process)
        rv = self.pick([0, 3]) if mode == model.MODE_NEW else self.pick([2, 3, 1, 0])
        fields = self.fields(process, qm, e, rv, self.iterations(), mode, self.llr(process, qm, e))
        words = list(process.words())
        if self.rng.random() < 0.06:
            beats = -(-e // 8)
            fields["tlast"] = f"early:{self.between(1, beats - 1)}" if beats > 1 and self.rng.random() < 0.5 else f"late:{self.between(1, 4)}"
            fields["expect"] = "length"
            self.defined[words] = False
        else:
            self.defined[words] = True
        self.emit(fields)
        self.last_words = (process.region, len(words))

        self.overwrite(words, process)
        if "tlast" in fields:
            self.processes.remove(process)

    def overwrite(self, words, owner=None):
        # most processes whose words were written over stop, the rest combine into what is left
        touched = set(words)
        for other in list(self.processes):
            if other is owner or touched.isdisjoint(other.words()):
                continue
            if not self.defined[list(other.words())].all() or self.rng.random() < 0.7:
                self.processes.remove(other)

    def reject(self):
        process = self.new_process()
        while process is None:
            process = self.new_process()
        qm, e = self.transmission(process)
        fields = self.fields(process, qm, e, 0, self.iterations(), self.pick([model.MODE_NEW, model.MODE_COMBINE]), "random")
        kind = self.pick(REJECTIONS)
        k = model.INFO_COLS[process.bg] * process.z
        n = model.CODE_COLS[process.bg] * process.z
        if kind == "z_size":
            fields["z"] = self.pick([z for z in range(1, 400) if z not in model.lifting_sizes()])
        elif kind == "z_lanes":
            fields["z"] = self.pick([z for z in model.lifting_sizes() if z > self.lanes] or [0])
        elif kind == "kp_large":
            fields["kp"] = k + self.between(1, 40)
        elif kind == "kp_small":
            fields["kp"] = self.between(0, model.CRC_LENGTHS[process.crc])
        elif kind == "qm":
            fields["qm"] = self.pick([0, 1, 3, 5, 7, 9, 10, 12, 15])
        elif kind == "e_zero":
            fields["e"] = 0
        elif kind == "e_odd":
            fields["e"] = e + self.between(1, qm - 1)
        elif kind == "e_large":
            fields["qm"], fields["e"] = self.pick([(2, model.E_MAX + 2), (4, model.E_MAX + 4), (6, model.E_MAX + 6)])
        elif kind == "ncb_small":
            fields["ncb"] = self.between(max(k - 2 * process.z - 20, 1), k - 2 * process.z)
        elif kind == "ncb_large":
            fields["ncb"] = n + self.between(1, 100)
        elif kind == "ncb_short":
            fields["kp"] = self.between(model.CRC_LENGTHS[process.crc] + 1, min(k, 2 * process.z + 30))
            fill_start = max(fields["kp"] - 2 * process.z, 0)
            fields["ncb"] = self.between(k - 2 * process.z + 1, min(k - 2 * process.z - fill_start + 31, n))
        elif kind == "layers_small":
            fields["layers"] = self.between(0, 3)
        elif kind == "layers_large":
            fields["layers"] = self.between(model.LAYERS_MAX[process.bg] + 1, 63)
        elif kind == "iter":
            fields["iter"] = 0
        elif kind == "region":
            fields["region"] = self.between(model.HARQ_WORDS - process.code.region_words + 1, 65535)
        fields["expect"] = "bad"
        self.emit(fields)

    def filler(self):
        # a region of noise under the next CBs, so that new data must clear what it finds
        process = self.new_process()
        if process is None:
            return
        qm, e = self.transmission(process)
        fields = self.fields(process, qm, e, self.pick([0, 1, 2, 3]), 1, model.MODE_NEW, self.pick(["random", "saturate"]))
        self.emit(fields)
        self.defined[list(process.words())] = True
        self.overwrite(process.words())
        self.last_words = (process.region, process.code.region_words)

    def case(self, count):
        since_sync = 0
        while len([line for line in self.lines if line.startswith("cb")]) < count:
            roll = self.rng.random()
            live = [p for p in self.processes if self.defined[list(p.words())].all()]
            if roll < 0.08:
                self.reject()
            elif roll < 0.14:
                self.filler()
            elif roll < 0.55 and live:
                self.send(self.pick(live), model.MODE_COMBINE)
            else:
                process = self.new_process()
                if process is None:
                    continue
                self.processes.append(process)
                self.send(process, model.MODE_NEW)
            since_sync += 1
            if since_sync >= 4 and self.rng.random() < 0.15:
                self.lines.append("sync")
                since_sync = 0
        return self.lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    draw = Draw(args.seed, args.lanes)
    count = int(draw.rng.integers(30, 61))
    lines = draw.case(count)
    header = [f"# drawn by dv/ldpc/model/gen_random.py --seed {args.seed} --lanes {args.lanes}, {count} CBs"]
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(header + lines) + "\n")


if __name__ == "__main__":
    main()
