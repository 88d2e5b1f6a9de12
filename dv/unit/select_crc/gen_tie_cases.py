#!/usr/bin/env python3
"""Leaf-event vectors for the sop_select and sop_crc unit test.

The leaf LLRs of a case are chosen per order value so that the paths named by
its plan end live and passing with the planned metrics, and every other path is
pruned at a CRC leaf. Expected kills and the outcome come from the rules of the
reference model, with its own survivor selection, CRC tables and winner key.
"""

import pathlib
import random
import sys
from itertools import combinations

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import sop_model as model  # noqa: E402

LIST_SIZE = model.LIST_SIZE
METRIC_MAX = model.METRIC_MAX
LLR_MAX = model.LLR_MAX
KIND_CODE = {"frozen": 0, "payload": 1, "crc": 2}


def charge(metric, llr):
    return min(metric + abs(llr), METRIC_MAX)


class Reference:
    """List state keyed by order value: metric and syndrome of every live path."""

    def __init__(self, k, rnti):
        self.columns = model.crc_columns(k)
        self.paths = {0: (0, model.crc_initial(k, rnti))}

    def parity(self, order, index):
        return (self.paths[order][1] >> index) & 1

    def step(self, kind, index, llrs):
        kills = set()
        if kind == "frozen":
            self.paths = {
                order: (charge(metric, llrs[order]) if llrs[order] < 0 else metric, syndrome)
                for order, (metric, syndrome) in self.paths.items()
            }
        elif kind == "crc":
            kept = {}
            for order, (metric, syndrome) in self.paths.items():
                hard = 1 if llrs[order] < 0 else 0
                if hard != (syndrome >> index) & 1:
                    kills.add(order)
                else:
                    kept[order] = (metric, syndrome ^ (hard << index))
            self.paths = kept
        else:
            children = []
            for order, (metric, _) in sorted(self.paths.items()):
                hard = 1 if llrs[order] < 0 else 0
                children.append((metric, 2 * order, order, hard))
                children.append((charge(metric, llrs[order]), 2 * order + 1, order, 1 - hard))
            survivors, orders = model._select(children, LIST_SIZE)
            paths = {}
            for (metric, _, parent, bit), order in zip(survivors, orders):
                syndrome = self.paths[parent][1] ^ (self.columns[index] if bit else 0)
                paths[order] = (metric, syndrome)
            self.paths = paths
        return kills

    def outcome(self):
        passing = [order for order, (_, syndrome) in self.paths.items() if syndrome == 0]
        if not passing:
            return model.STATUS_FAIL, 0, 0
        winner = min(passing, key=lambda order: (self.paths[order][0], order))
        return model.STATUS_PASS, winner, self.paths[winner][0]


def crc_llr(rng, bit):
    magnitude = rng.randint(1, LLR_MAX)
    return -magnitude if bit else rng.randint(0, LLR_MAX)


def split_charge(total, slots):
    """Charges of at most LLR_MAX each over the given number of frozen leaves."""
    charges = []
    for _ in range(slots):
        step = min(LLR_MAX, total)
        charges.append(step)
        total -= step
    if total:
        raise ValueError("not enough frozen leaves for the planned charge")
    return charges


def build_case(name, k, e, rnti, plan, base, seed):
    """plan maps a final order value to its final metric and how it gets there."""
    rng = random.Random(seed)
    types = model.leaf_types(k, e)
    last_payload = max(i for i, (kind, _) in enumerate(types) if kind == "payload")
    first_payload = min(i for i, (kind, _) in enumerate(types) if kind == "payload")
    early_frozen = [i for i in range(first_payload) if types[i][0] == "frozen"]
    late_frozen = [i for i in range(last_payload + 1, len(types)) if types[i][0] == "frozen"]
    late_crc = [i for i in range(last_payload + 1, len(types)) if types[i][0] == "crc"]

    reference = Reference(k, rnti)
    root_charges = dict(zip(early_frozen, split_charge(base, len(early_frozen)) if base else []))
    late_charges = {}
    kill_at = {}
    leaves = []
    for leaf, (kind, index) in enumerate(types):
        llrs = [rng.randint(-LLR_MAX, LLR_MAX) for _ in range(LIST_SIZE)]

        # final plan, once the last payload leaf has fixed the order values
        if leaf == last_payload + 1:
            if sorted(reference.paths) != list(range(LIST_SIZE)):
                raise ValueError(f"{name}: list not full after the last payload leaf")
            doomed = [order for order in range(LIST_SIZE) if order not in plan]
            rng.shuffle(doomed)
            for number, order in enumerate(doomed):
                kill_at[order] = late_crc[number * len(late_crc) // (len(doomed) + 1)]
            ceiling = min(metric for metric, _ in plan.values())
            for order, (metric, _) in reference.paths.items():
                if order in plan:
                    wanted, how = plan[order]
                    extra = rng.randint(1, 300) if how == "clamp" else 0
                    total = wanted - metric + extra
                    if total < 0 or (how == "clamp" and wanted != METRIC_MAX):
                        raise ValueError(f"{name}: path {order} cannot reach its metric")
                else:
                    total = rng.randint(0, max(0, min(200, ceiling - 1 - metric)))
                late_charges[order] = dict(zip(late_frozen, split_charge(total, len(late_frozen))))

        if leaf < first_payload and kind == "frozen":
            llrs[0] = -root_charges[leaf] if base else abs(llrs[0])
        elif leaf <= last_payload and kind == "frozen":
            llrs = [-rng.randint(0, 20) if rng.random() < 0.5 else rng.randint(0, LLR_MAX)
                    for _ in range(LIST_SIZE)]
        elif leaf <= last_payload and kind == "payload":
            llrs = [rng.choice((-1, 1)) * rng.randint(0, 40) for _ in range(LIST_SIZE)]
        elif kind == "frozen":
            for order in reference.paths:
                step = late_charges[order][leaf]
                llrs[order] = -step if step else rng.randint(0, LLR_MAX)
        if kind == "crc":
            for order in reference.paths:
                bit = reference.parity(order, index)
                llrs[order] = crc_llr(rng, bit ^ (kill_at.get(order) == leaf))

        kills = reference.step(kind, index, llrs)
        kill_mask = sum(1 << order for order in kills)
        leaves.append((KIND_CODE[kind], index, llrs, kill_mask))

    status, winner, metric = reference.outcome()
    final = reference.paths
    if sorted(final) != sorted(plan) or any(final[o][0] != plan[o][0] for o in plan):
        raise ValueError(f"{name}: final paths {final} differ from the plan {plan}")
    live_mask = sum(1 << order for order in final)
    metrics = [final[order][0] if order in final else 0 for order in range(LIST_SIZE)]
    return name, k, rnti, leaves, (status, winner, metric, live_mask, metrics)


def cases():
    rng = random.Random(13)
    found = []

    def add(name, k, e, plan, base):
        rnti = rng.choice((0x0000, 0xFFFF, rng.randint(1, 0xFFFE)))
        found.append(build_case(name, k, e, rnti, plan, base, rng.getrandbits(32)))

    # two paths tied at 4095, one reaching it exactly and one by saturation, in
    # both assignments of the two histories to the smaller order value
    for low, high in combinations(range(LIST_SIZE), 2):
        add(f"tie_{low}{high}_exact_low", 8, 128,
            {low: (METRIC_MAX, "exact"), high: (METRIC_MAX, "clamp")}, rng.randint(2900, 3300))
        add(f"tie_{low}{high}_exact_high", 8, 128,
            {low: (METRIC_MAX, "clamp"), high: (METRIC_MAX, "exact")}, rng.randint(2900, 3300))

    # three-way and eight-way ties at 4095
    for orders in ((1, 4, 6), (0, 3, 7), (2, 5, 7), (5, 6, 7)):
        add("tie3_" + "".join(map(str, orders)), 8, 128,
            {o: (METRIC_MAX, rng.choice(("exact", "clamp"))) for o in orders}, rng.randint(2900, 3300))
    add("tie8", 8, 128, {o: (METRIC_MAX, "clamp") for o in range(LIST_SIZE)}, 3000)

    # every metric saturated before the first payload leaf, N = 512
    for orders in ((2, 5), (0, 7), (6, 7), (3, 4, 6)):
        add("saturated_" + "".join(map(str, orders)), 20, 400,
            {o: (METRIC_MAX, "exact") for o in orders}, METRIC_MAX)

    # controls below saturation: the tie still goes to the smaller order value
    # and a passing path at 4095 loses on metric
    for low, high, spare in ((1, 6, 0), (4, 5, 2), (0, 7, 3)):
        add(f"control_{low}{high}_3800", 8, 128,
            {low: (3800, "exact"), high: (3800, "exact"), spare: (METRIC_MAX, "clamp")},
            rng.randint(2900, 3300))
    for low, high in ((2, 3), (0, 6)):
        add(f"control_{high}_at_4094", 8, 128,
            {low: (METRIC_MAX, "clamp"), high: (METRIC_MAX - 1, "exact")}, rng.randint(2900, 3300))
    return found


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen_tie_cases.py <vector file>")
    found = cases()
    with open(sys.argv[1], "w") as out:
        out.write(f"{len(found)}\n")
        for name, k, rnti, leaves, (status, winner, metric, live, metrics) in found:
            out.write(f"{name} {k} {rnti} {len(leaves)}\n")
            for kind, index, llrs, kill_mask in leaves:
                out.write(f"{kind} {index} {' '.join(map(str, llrs))} {kill_mask}\n")
            out.write(f"{status} {winner} {metric} {live} {' '.join(map(str, metrics))}\n")
    print(f"{len(found)} cases written to {sys.argv[1]}")


if __name__ == "__main__":
    main()
