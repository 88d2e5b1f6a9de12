"""AWGN channel and max-log demapper of the testbench, for the constellations of py3gpp's nrSymbolModulate."""

from functools import lru_cache

import numpy as np

LLR_MIN = -32
LLR_MAX = 31

# scale from max-log LLRs to the 6-bit soft bits of the LLR port per Qm, chosen by the accuracy run
LLR_SCALE = {2: 3.0, 4: 5.0, 6: 5.0, 8: 5.0}


@lru_cache(maxsize=None)
def pam(qm):
    """Levels of one dimension and their bits, in the order of nrSymbolModulate's even (I) or odd (Q) bits."""
    m = qm // 2
    bits = (np.arange(1 << m)[:, None] >> np.arange(m - 1, -1, -1)) & 1
    signs = 1 - 2 * bits
    level = signs[:, m - 1].astype(float)
    for k in range(m - 2, -1, -1):
        level = signs[:, k] * ((1 << (m - 1 - k)) - level)
    return level / np.sqrt(2 * (4**m - 1) / 3), bits


def modulate(bits, qm):
    """Symbols of rows of bits, Qm bits per symbol."""
    bits = np.asarray(bits)
    groups = bits.reshape(bits.shape[:-1] + (-1, qm))
    m = qm // 2
    weights = 1 << np.arange(m - 1, -1, -1)
    levels, _ = pam(qm)
    real = levels[groups[..., 0::2] @ weights]
    imag = levels[groups[..., 1::2] @ weights]
    return real + 1j * imag


def awgn(rng, symbols, snr_db):
    """Complex noise at Es/N0 = snr_db for symbols of unit average energy; returns the noise density too."""
    n0 = 10 ** (-snr_db / 10)
    normal = rng.standard_normal(symbols.shape + (2,))
    noise = normal[..., 0] + 1j * normal[..., 1]
    return symbols + np.sqrt(n0 / 2) * noise, n0


def demap(received, qm, n0):
    """Max-log LLRs, positive for a 0 bit, Qm per symbol in bit order."""
    levels, bits = pam(qm)
    m = qm // 2
    out = np.empty(received.shape + (qm,))
    for part, offset in ((received.real, 0), (received.imag, 1)):
        distance = (part[..., None] - levels) ** 2
        for k in range(m):
            one = distance[..., bits[:, k] == 1].min(axis=-1)
            zero = distance[..., bits[:, k] == 0].min(axis=-1)
            out[..., 2 * k + offset] = (one - zero) / n0
    return out.reshape(received.shape[:-1] + (-1,))


def quantize(llrs, scale):
    """Soft bits of the LLR port: scaled, rounded to nearest (ties to even) and saturated."""
    return np.clip(np.rint(scale * llrs), LLR_MIN, LLR_MAX).astype(np.int16)
