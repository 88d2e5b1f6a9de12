#!/usr/bin/env python3
"""Show that mutant m25 cannot change a leaf pattern for any legal job.

The mutant drops the first kept interleaver position (n - e) of a puncturing job
from the eligible set. Every legal puncturing job is checked against the pattern
reference: that position must be pre-frozen or outside the K + 24 most reliable
eligible positions.
"""

import sys
from pathlib import Path

import numpy as np
from py3gpp.helper import generate_5g_ranking
from py3gpp.nrRateMatchPolar import subblock_interleaving

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "unit" / "pattern"))

import pattern_ref as ref  # noqa: E402

K_MAX = 140
E_MAX = 2048


def main():
    reliability = {}
    interleaver = {}
    for n_log in range(ref.N_LOG_MIN, ref.N_LOG_MAX + 1):
        n = 1 << n_log
        order = generate_5g_ranking(0, n, sort=False)[0]
        rank = np.empty(n, dtype=int)
        rank[np.asarray(order, dtype=int)] = np.arange(n)
        reliability[n] = rank
        interleaver[n] = np.asarray(subblock_interleaving(np.arange(n)), dtype=int)

    jobs = 0
    selected = []
    for k in range(1, K_MAX + 1):
        kc = k + ref.CRC_LEN
        for e in range(kc, E_MAX + 1):
            n_log, mode = ref.job_for(k, e)
            if mode != ref.PUNCTURING:
                continue
            jobs += 1
            n = 1 << n_log
            edge = interleaver[n][n - e]
            frozen = np.zeros(n, dtype=bool)
            frozen[interleaver[n][: n - e]] = True
            if 4 * e >= 3 * n:
                frozen[: -(-(3 * n - 2 * e) // 4)] = True
            else:
                frozen[: -(-(9 * n - 4 * e) // 16)] = True
            if frozen[edge]:
                continue
            better = np.count_nonzero(~frozen & (reliability[n] > reliability[n][edge]))
            if better < kc:
                selected.append((k, e))

    print(f"{jobs} puncturing jobs, edge position selected in {len(selected)}")
    if selected:
        print("first:", selected[:10])
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
