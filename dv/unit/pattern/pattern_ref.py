import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

CRC_LEN = 24
N_LOG_MIN = 5
N_LOG_MAX = 9

REPETITION = 0
PUNCTURING = 1
SHORTENING = 2

FROZEN = 0
PAYLOAD = 1
CRC = 2


def code_length_log(kc, e):
    """Mother code length exponent of 38.212 section 5.3.1.2 with nmax = 9."""
    ceil_log_e = (e - 1).bit_length()
    if 8 * e <= 9 * (1 << (ceil_log_e - 1)) and 16 * kc < 9 * e:
        n1 = ceil_log_e - 1
    else:
        n1 = ceil_log_e
    n2 = (8 * kc - 1).bit_length()
    return max(min(n1, n2, N_LOG_MAX), N_LOG_MIN)


def rate_match_mode(kc, e, n):
    if e >= n:
        return REPETITION
    if 16 * kc <= 7 * e:
        return PUNCTURING
    return SHORTENING


def job_for(k, e):
    kc = k + CRC_LEN
    n_log = code_length_log(kc, e)
    return n_log, rate_match_mode(kc, e, 1 << n_log)


def pre_frozen(n, e, mode):
    """Pre-frozen u indices of 38.212 section 5.4.1.1."""
    frozen = set()
    if mode == REPETITION:
        return frozen
    interleaver = subblock_interleaving(np.arange(n))
    if mode == PUNCTURING:
        frozen.update(int(u) for u in interleaver[: n - e])
        if 4 * e >= 3 * n:
            bound = -(-(3 * n - 2 * e) // 4)
        else:
            bound = -(-(9 * n - 4 * e) // 16)
        frozen.update(range(bound))
    else:
        frozen.update(int(u) for u in interleaver[e:])
    return frozen


def leaf_types(k, e):
    """List of (kind, index) for u = 0..N-1."""
    kc = k + CRC_LEN
    n_log, mode = job_for(k, e)
    n = 1 << n_log
    order = generate_5g_ranking(0, n, sort=False)[0]
    frozen = pre_frozen(n, e, mode)
    eligible = [int(u) for u in order if int(u) not in frozen]
    info = sorted(eligible[-kc:])
    pi = polar_precode_interleave(kc)
    types = [(FROZEN, 0)] * n
    for position, u in enumerate(info):
        bit = int(pi[position])
        types[u] = (PAYLOAD, bit) if bit < k else (CRC, bit - k)
    return n_log, mode, types
