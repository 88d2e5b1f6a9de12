"""Code block encoder for the vectors, built on py3gpp and kept apart from the model."""

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

CRC_NAMES = {1: "16", 2: "24A", 3: "24B"}
MODULATIONS = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
INFO_COLS = {1: 22, 2: 10}
NOISELESS_LLR = 8


def attach_crc(payload, crc):
    payload = np.asarray(payload, dtype=int)
    if crc == 0:
        return payload.copy()
    return nrCRCEncode(payload, CRC_NAMES[crc])[:, 0].astype(int)


def contained_set(z):
    for index, sizes in enumerate(getZarray()):
        if z in sizes:
            return index
    raise ValueError(f"{z} is not a lifting size")


def py3gpp_set(bg, z):
    """Set index that nrLDPCEncode 0.6.0 picks, by its own search over k_b * Z >= K."""
    k = INFO_COLS[bg] * z
    if bg == 1:
        k_b = 22
    else:
        k_b = 10 if k > 640 else 9 if k > 560 else 8 if k > 192 else 6
    best = None
    for index, sizes in enumerate(getZarray()):
        for size in sizes:
            if k_b * size >= k and (best is None or k_b * size < best[0]):
                best = (k_b * size, index)
    return best[1]


def ldpc_encode(blocks, bg, z):
    """Codewords of CBs given as columns of K bits (-1 for fillers), first 2Z bits punctured, fillers -1.

    For BG2 with K <= 640, nrLDPCEncode 0.6.0 takes a k_b below 10, which both
    breaks its matrix split and can pick a set that does not contain Z. Such
    CBs are encoded with the same module's base-graph loader and encoder on
    the set that contains Z, as 3GPP TS 38.212 section 5.3.2 requires.
    """
    blocks = np.asarray(blocks, dtype=float)
    if blocks.ndim == 1:
        return ldpc_encode(blocks[:, None], bg, z)[:, 0]
    k = INFO_COLS[bg] * z
    if blocks.shape[0] != k:
        raise ValueError("block length is not K")
    if bg == 1 or k > 640:
        return nrLDPCEncode(blocks, bg).astype(int)

    fillers = blocks[:, 0] == -1
    parts = _gen_submat(_load_basegraph(contained_set(z), bg), INFO_COLS[bg], z, bg)
    codewords = []
    for column in blocks.T:
        codeword = _encode(np.where(fillers, 0, column), *parts).astype(int)
        codeword[:k][fillers] = -1
        codewords.append(codeword[2 * z :])
    return np.stack(codewords, axis=1)


def encode_cbs(payloads, bg, z, kp, crc):
    """Codewords with fillers of payloads of KP - L bits, one column each."""
    blocks = np.full((INFO_COLS[bg] * z, len(payloads)), -1)
    for column, payload in enumerate(payloads):
        bits = attach_crc(payload, crc)
        if len(bits) != kp:
            raise ValueError("payload length does not match KP")
        blocks[:kp, column] = bits
    return ldpc_encode(blocks, bg, z)


def encode_cb(payload, bg, z, kp, crc):
    return encode_cbs([payload], bg, z, kp, crc)[:, 0]


def rate_match(codeword, e, rv, qm):
    """E bits of a codeword at Ncb = N, as py3gpp selects and interleaves them."""
    return nrRateMatchLDPC(np.asarray(codeword).reshape(-1, 1), e, rv, MODULATIONS[qm], 1).astype(int)


def noiseless_llrs(bits):
    """+8 for a 0 bit and -8 for a 1 bit."""
    return np.where(np.asarray(bits) == 0, NOISELESS_LLR, -NOISELESS_LLR)
