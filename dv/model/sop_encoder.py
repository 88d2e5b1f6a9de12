"""Encoders that the model is checked against.

Repetition cases are encoded with py3gpp. Puncturing and shortening need the
sionna 5G polar encoder, which is imported only when such a case is encoded.
"""

import math

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

CRC_LEN = 24


def crc_block(payload, rnti):
    """Payload followed by its RNTI-masked CRC, computed over 24 leading ones."""
    block = np.concatenate([np.ones(CRC_LEN, int), np.asarray(payload, int)])
    coded = nrCRCEncode(block, "24C", rnti)[:, 0]
    return coded[CRC_LEN:].astype(int)


def mother_length(k, e):
    """Code length of 38.212 section 5.3.1 with nmin 5 and nmax 9."""
    kc = k + CRC_LEN
    if e <= (9 / 8) * 2 ** (math.ceil(math.log2(e)) - 1) and kc / e < 9 / 16:
        n1 = math.ceil(math.log2(e)) - 1
    else:
        n1 = math.ceil(math.log2(e))
    n2 = math.ceil(math.log2(8 * kc))
    return 2 ** max(min(n1, n2, 9), 5)


def encode_repetition(payload, k, e, rnti):
    n = mother_length(k, e)
    codeword = nrPolarEncode(crc_block(payload, rnti), e, nmax=int(math.log2(n)), iil=True)
    return [int(x) for x in nrRateMatchPolar(codeword, k + CRC_LEN, e)]


def _extra_frozen_bound(n, e):
    if e >= 3 * n / 4:
        return math.ceil(3 * n / 4 - e / 2)
    return math.ceil(9 * n / 16 - e / 4)


def _sionna_rate_match(k, e):
    """Frozen set, sub-block interleaving and bit selection from sionna.

    sionna 2.2.0 pre-freezes the indices below ceil(3N/4 - E/2) - 1 (or the
    9N/16 form) when puncturing, one fewer than 38.212 section 5.4.1.1. The
    missing index is frozen here, and the most reliable remaining position
    takes its place, so that the check stays on the standard.
    """
    from sionna.phy.fec.polar.encoding import Polar5GEncoder
    from sionna.phy.fec.polar.utils import generate_5g_ranking

    encoder = Polar5GEncoder(k, e, channel_type="downlink")
    n = encoder.n_polar
    frozen = set(int(u) for u in encoder.frozen_pos)
    kc = k + CRC_LEN
    if e < n and 16 * kc <= 7 * e:
        missing = _extra_frozen_bound(n, e) - 1
        if missing not in frozen:
            frozen.add(missing)
            ranking, _ = generate_5g_ranking(0, n, sort=False)
            best = next(int(u) for u in reversed(ranking) if int(u) in frozen and int(u) != missing
                        and _eligible_after_prefreeze(encoder, int(u), n, e))
            frozen.discard(best)
    return encoder, n, np.array(sorted(frozen))


def _eligible_after_prefreeze(encoder, u, n, e):
    pattern = encoder.subblock_interleaving(np.arange(n))
    if u < _extra_frozen_bound(n, e):
        return False
    return u not in set(int(x) for x in pattern[: n - e])


def encode_sionna(payload, k, e, rnti):
    import torch
    from sionna.phy.fec.polar.encoding import PolarEncoder

    encoder, n, frozen = _sionna_rate_match(k, e)
    block = crc_block(payload, rnti)
    interleaved = encoder.input_interleaver(block)
    polar = PolarEncoder(frozen, n)
    codeword = polar(torch.tensor(interleaved[None, :], dtype=torch.float32))
    matched = codeword[0, torch.as_tensor(encoder._ind_rate_matching.astype(int))]
    return [int(x) for x in matched.round().int().tolist()]


def sionna_info_positions(k, e):
    _, n, frozen = _sionna_rate_match(k, e)
    return sorted(set(range(n)) - set(int(u) for u in frozen))


def encode(payload, k, e, rnti):
    if e >= mother_length(k, e):
        return encode_repetition(payload, k, e, rnti)
    return encode_sionna(payload, k, e, rnti)
