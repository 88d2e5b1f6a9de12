"""Transaction-level reference model of the Soursop-SCL polar decoder."""

from functools import lru_cache

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateRecoverPolar import subblock_interleaving

LIST_SIZE = 8
CRC_LEN = 24
K_MIN = 1
K_MAX = 140
E_MAX = 2048
N_LOG_MIN = 5
N_LOG_MAX = 9
LLR_MAX = 127
METRIC_MAX = 4095
CYCLES_MAX = 65535

STATUS_PASS = 0
STATUS_FAIL = 1
STATUS_EARLY_STOP = 2
STATUS_BAD_DESC = 3
STATUS_LEN_ERR = 4


def _ceil_log2(x):
    return (x - 1).bit_length()


def code_params(k, e):
    kc = k + CRC_LEN
    m = _ceil_log2(e)
    if 8 * e <= 9 * (1 << (m - 1)) and 16 * kc < 9 * e:
        n1 = m - 1
    else:
        n1 = m
    n2 = _ceil_log2(8 * kc)
    n_log = max(min(n1, n2, N_LOG_MAX), N_LOG_MIN)
    n = 1 << n_log
    if e >= n:
        mode = "repetition"
    elif 16 * kc <= 7 * e:
        mode = "puncturing"
    else:
        mode = "shortening"
    return n_log, mode


def descriptor_ok(k, e):
    return K_MIN <= k <= K_MAX and k + CRC_LEN <= e <= E_MAX


@lru_cache(maxsize=None)
def interleaver_pattern(n):
    """J(p): the mother-code position sent at position p of the interleaved sequence."""
    return tuple(int(x) for x in subblock_interleaving(np.arange(n)))


def _sat(x, limit):
    return max(-limit, min(limit, x))


def rate_recover(llrs, k, e, saturate=True):
    n_log, mode = code_params(k, e)
    n = 1 << n_log
    limit = LLR_MAX if saturate else float("inf")
    zero = 0 if saturate else 0.0
    y = [zero] * n

    # bit collection inverse
    if mode == "repetition":
        for index, value in enumerate(llrs[:e]):
            if index < n:
                y[index] = value
            else:
                y[index % n] = _sat(y[index % n] + value, limit)
    elif mode == "puncturing":
        for index, value in enumerate(llrs[:e]):
            y[n - e + index] = value
    else:
        for index, value in enumerate(llrs[:e]):
            y[index] = value
        for index in range(e, n):
            y[index] = LLR_MAX if saturate else 1.0e9

    # sub-block deinterleaving
    pattern = interleaver_pattern(n)
    channel = [zero] * n
    for position, value in enumerate(y):
        channel[pattern[position]] = value
    return channel


def rate_recover_float(llrs, k, e):
    return rate_recover([float(x) for x in llrs], k, e, saturate=False)


@lru_cache(maxsize=None)
def _leaf_table(k, e):
    n_log, mode = code_params(k, e)
    n = 1 << n_log
    kc = k + CRC_LEN
    pattern = interleaver_pattern(n)

    # pre-frozen set
    prefrozen = set()
    if mode == "puncturing":
        prefrozen.update(pattern[: n - e])
        if 4 * e >= 3 * n:
            bound = -((2 * e - 3 * n) // 4)
        else:
            bound = -((4 * e - 9 * n) // 16)
        prefrozen.update(range(bound))
    elif mode == "shortening":
        prefrozen.update(pattern[e:])

    # most reliable eligible positions
    ranking, _ = generate_5g_ranking(0, n, sort=False)
    eligible = [int(u) for u in ranking if int(u) not in prefrozen]
    info = sorted(eligible[-kc:])
    if len(info) != kc:
        raise ValueError("too few eligible positions")

    interleave = polar_precode_interleave(kc)
    types = [("frozen", 0)] * n
    for rank, u in enumerate(info):
        bit = int(interleave[rank])
        types[u] = ("payload", bit) if bit < k else ("crc", bit - k)
    return tuple(types)


def leaf_types(k, e):
    return list(_leaf_table(k, e))


def crc_parity(message, rnti=0):
    """The 24 parity bits of the DCI CRC over 24 ones followed by message."""
    block = np.concatenate([np.ones(CRC_LEN, int), np.asarray(message, int)])
    coded = nrCRCEncode(block, "24C", rnti)
    return [int(x) for x in coded[-CRC_LEN:, 0]]


def _bits_to_word(bits):
    word = 0
    for index, bit in enumerate(bits):
        word |= (bit & 1) << index
    return word


@lru_cache(maxsize=None)
def crc_columns(k):
    """Parity change (bit m is parity m) for each payload bit j."""
    columns = []
    for j in range(k):
        block = np.zeros(k + CRC_LEN, int)
        block[CRC_LEN + j] = 1
        coded = nrCRCEncode(block, "24C", 0)
        columns.append(_bits_to_word(int(x) for x in coded[-CRC_LEN:, 0]))
    return tuple(columns)


def crc_initial(k, rnti):
    return _bits_to_word(crc_parity([0] * k, rnti))


def _select(children, count):
    """Survivors of a payload leaf: the smallest live children under (metric, index)."""
    ranked = sorted(children, key=lambda child: (child[0], child[1]))
    survivors = ranked[:count]
    by_index = sorted(range(len(survivors)), key=lambda i: survivors[i][1])
    order = [0] * len(survivors)
    for rank, i in enumerate(by_index):
        order[i] = rank
    return survivors, order


def _trailing_zeros(x):
    return (x & -x).bit_length() - 1


def _decode(channel, k, e, rnti, fixed, trace):
    n_log, _ = code_params(k, e)
    n = 1 << n_log
    types = _leaf_table(k, e)
    columns = crc_columns(k)

    if fixed:
        dtype = np.int32
        channel_row = np.clip(np.asarray(channel, dtype), -LLR_MAX, LLR_MAX)
    else:
        dtype = np.float64
        channel_row = np.asarray(channel, dtype)
    if channel_row.shape != (n,):
        raise ValueError("channel must hold N values")

    def saturate(x):
        return np.clip(x, -LLR_MAX, LLR_MAX) if fixed else x

    def charge(metric, llr):
        total = metric + abs(llr)
        return min(total, METRIC_MAX) if fixed else total

    # per-path state, one row per live path
    alpha = [None] * (n_log + 1)
    alpha[n_log] = channel_row[None, :]
    beta = [None] * n_log
    metric = [0 if fixed else 0.0]
    order = [0]
    syndrome = [crc_initial(k, rnti)]
    payload = np.zeros((1, k), np.uint8)
    events = [] if trace else None

    for leaf in range(n):
        # tree walk to the leaf
        if leaf == 0:
            top = n_log
        else:
            top = _trailing_zeros(leaf)
            half = 1 << top
            above = alpha[top + 1]
            a = above[:, :half]
            b = above[:, half:]
            sign = 1 - 2 * beta[top].astype(dtype)
            alpha[top] = saturate(b + a * sign)
        for level in range(top - 1, -1, -1):
            half = 1 << level
            above = alpha[level + 1]
            a = above[:, :half]
            b = above[:, half:]
            alpha[level] = np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
        llr = alpha[0][:, 0]
        if fixed:
            llr_list = [int(x) for x in llr]
        else:
            llr_list = [float(x) for x in llr]
        hard = [1 if x < 0 else 0 for x in llr_list]
        kind, index = types[leaf]

        if trace:
            events.append(
                dict(
                    leaf=leaf,
                    kind=kind,
                    index=index,
                    paths=[
                        dict(order=order[p], metric=metric[p], llr=llr_list[p])
                        for p in range(len(order))
                    ],
                )
            )

        # leaf decision
        if kind == "frozen":
            bits = [0] * len(order)
            metric = [
                charge(metric[p], llr_list[p]) if hard[p] else metric[p]
                for p in range(len(order))
            ]
        elif kind == "crc":
            live = [p for p in range(len(order)) if hard[p] == (syndrome[p] >> index) & 1]
            if not live:
                result = dict(status=STATUS_EARLY_STOP, metric=0, payload=[0] * k, leaf=leaf)
                if trace:
                    result["trace"] = events
                return result
            bits = [hard[p] for p in live]
            metric = [metric[p] for p in live]
            order = [order[p] for p in live]
            syndrome = [syndrome[p] ^ (hard[p] << index) for p in live]
            rows = np.asarray(live)
            for level in range(n_log):
                if alpha[level] is not None:
                    alpha[level] = alpha[level][rows]
                if beta[level] is not None:
                    beta[level] = beta[level][rows]
            payload = payload[rows]
        else:
            children = []
            for p in range(len(order)):
                children.append((metric[p], 2 * order[p], p, hard[p]))
                children.append(
                    (charge(metric[p], llr_list[p]), 2 * order[p] + 1, p, 1 - hard[p])
                )
            survivors, order = _select(children, LIST_SIZE)
            parents = [child[2] for child in survivors]
            bits = [child[3] for child in survivors]
            metric = [child[0] for child in survivors]
            syndrome = [
                syndrome[parent] ^ (columns[index] if bit else 0)
                for parent, bit in zip(parents, bits)
            ]
            rows = np.asarray(parents)
            for level in range(n_log):
                if alpha[level] is not None:
                    alpha[level] = alpha[level][rows]
                if beta[level] is not None:
                    beta[level] = beta[level][rows]
            payload = payload[rows]
            payload[:, index] = bits
            if trace:
                events[-1]["survivors"] = [
                    dict(parent_order=events[-1]["paths"][parent]["order"], bit=bit,
                         metric=m, order=o)
                    for parent, bit, m, o in zip(parents, bits, metric, order)
                ]

        # partial sums
        partial = np.asarray(bits, np.uint8)[:, None]
        level = 0
        while (leaf >> level) & 1:
            partial = np.concatenate([beta[level] ^ partial, partial], axis=1)
            level += 1
        if level < n_log:
            beta[level] = partial

    # final check and winner
    passing = [p for p in range(len(order)) if syndrome[p] == 0]
    if not passing:
        result = dict(status=STATUS_FAIL, metric=0, payload=[0] * k, passing=[])
    else:
        winner = min(passing, key=lambda p: (metric[p], order[p]))
        result = dict(
            status=STATUS_PASS,
            metric=metric[winner],
            payload=[int(x) for x in payload[winner]],
            passing=sorted((metric[p], order[p]) for p in passing),
        )
    if trace:
        result["trace"] = events
    return result


def decode_fixed(channel, k, e, rnti, trace=False):
    return _decode(channel, k, e, rnti, True, trace)


def decode_float(channel_float, k, e, rnti, trace=False):
    return _decode(channel_float, k, e, rnti, False, trace)


def llrs_from_beats(beats, e):
    llrs = []
    for index in range(e):
        word = beats[index // 8]
        value = (word >> (8 * (index % 8))) & 0x3F
        llrs.append(value - 64 if value & 0x20 else value)
    return llrs


def result_header(status, k, metric, tag, cycles=0):
    return (
        (status & 0x7)
        | (k & 0xFF) << 8
        | (metric & 0xFFF) << 16
        | (min(cycles, CYCLES_MAX) & 0xFFFF) << 32
        | (tag & 0xFFFF) << 48
    )


def payload_beats(bits):
    words = [0] * ((len(bits) + 63) // 64)
    for j, bit in enumerate(bits):
        words[j // 64] |= (bit & 1) << (j % 64)
    return words


def split_descriptor(desc_word):
    return dict(
        k=desc_word & 0xFF,
        e=(desc_word >> 16) & 0xFFFF,
        rnti=(desc_word >> 32) & 0xFFFF,
        tag=(desc_word >> 48) & 0xFFFF,
    )


def make_descriptor(k, e, rnti, tag, reserved=0):
    return (
        (k & 0xFF)
        | (reserved & 0xFF) << 8
        | (e & 0xFFFF) << 16
        | (rnti & 0xFFFF) << 32
        | (tag & 0xFFFF) << 48
    )


def has_packet(desc_word):
    """A descriptor has an LLR packet unless it is rejected with E equal to zero."""
    fields = split_descriptor(desc_word)
    return descriptor_ok(fields["k"], fields["e"]) or fields["e"] != 0


def candidate(desc_word, beats):
    """Expected result of one candidate.

    beats is the LLR packet up to and including its TLAST beat, or an empty
    list for a descriptor without a packet.
    """
    fields = split_descriptor(desc_word)
    k, e, rnti, tag = fields["k"], fields["e"], fields["rnti"], fields["tag"]
    outcome = dict(k=k, e=e, rnti=rnti, tag=tag, metric=0, payload=[], beats=[])

    if not descriptor_ok(k, e):
        outcome["status"] = STATUS_BAD_DESC
    elif len(beats) != (e + 7) // 8:
        outcome["status"] = STATUS_LEN_ERR
    else:
        channel = rate_recover(llrs_from_beats(beats, e), k, e)
        decoded = decode_fixed(channel, k, e, rnti)
        outcome["status"] = decoded["status"]
        outcome["metric"] = decoded["metric"]
        if decoded["status"] == STATUS_PASS:
            outcome["payload"] = decoded["payload"]
            outcome["beats"] = payload_beats(decoded["payload"])

    outcome["header"] = result_header(outcome["status"], k, outcome["metric"], tag)
    return outcome
