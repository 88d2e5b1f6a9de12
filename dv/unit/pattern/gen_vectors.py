#!/usr/bin/env python3

import random
import sys

import pattern_ref as ref

K_MIN = 1
K_MAX = 140
E_MAX = 2048

POP_EVERY_CYCLE = 0
POP_RANDOM_GAPS = 1
POP_RESTART = 2


def legal(k, e):
    return K_MIN <= k <= K_MAX and k + ref.CRC_LEN <= e <= E_MAX


def job_cases(rng):
    cases = []

    # every code length and mode that a legal job can reach
    reach = {}
    for k in range(K_MIN, K_MAX + 1):
        for e in range(k + ref.CRC_LEN, E_MAX + 1):
            reach.setdefault(ref.job_for(k, e), []).append((k, e))
    for key in sorted(reach):
        jobs = reach[key]
        cases += [jobs[0], jobs[-1], min(jobs), max(jobs)]
        cases += rng.sample(jobs, min(4, len(jobs)))

    # e next to the code length
    for n_log in range(ref.N_LOG_MIN, ref.N_LOG_MAX + 1):
        n = 1 << n_log
        for e in (n - 2, n - 1, n, n + 1, n + 2):
            for k in (1, 8, 40, 100, 140):
                if legal(k, e):
                    cases.append((k, e))

    # both sides of the puncture or shorten boundary
    for k in list(range(K_MIN, K_MAX + 1, 7)) + [K_MAX]:
        kc = k + ref.CRC_LEN
        e_punct = -(-16 * kc // 7)
        for e in (e_punct - 1, e_punct):
            if legal(k, e):
                cases.append((k, e))

    # puncturing jobs whose non-frozen set moves when the extra-frozen bound is off by one
    cases += [(53, 195), (35, 195), (103, 386), (50, 192), (137, 385), (133, 386)]

    # longest reliability walks of each direction and mode
    cases += [(104, 288), (104, 256), (87, 254), (40, 128), (31, 126), (140, 374), (140, 257)]

    # smallest and largest payload
    for k in (1, 140):
        for e in (k + 24, k + 25, 100, 200, 256, 300, 511, 512, 513, 1000, 1024, 2048):
            if legal(k, e):
                cases.append((k, e))

    # random jobs
    for _ in range(120):
        k = rng.randint(K_MIN, K_MAX)
        cases.append((k, rng.randint(k + ref.CRC_LEN, E_MAX)))

    unique = []
    for case in cases:
        if case not in unique:
            unique.append(case)
    return unique


def main():
    out_path = sys.argv[1]
    rng = random.Random(5)
    jobs = job_cases(rng)
    with open(out_path, "w", encoding="ascii") as out:
        out.write(f"{len(jobs)}\n")
        for index, (k, e) in enumerate(jobs):
            n_log, mode, types = ref.leaf_types(k, e)
            pop_mode = index % 3
            restart_at = rng.randint(1, (1 << n_log) - 1) if pop_mode == POP_RESTART else 0
            out.write(f"{k} {e} {n_log} {mode} {pop_mode} {restart_at}\n")
            for kind, bit in types:
                out.write(f"{kind} {bit}\n")


if __name__ == "__main__":
    main()
