import sys
from pathlib import Path

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import nrDLSCHInfo
from py3gpp.nrLDPCEncode import _check_cw, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC
from py3gpp.nrSymbolDemodulate import nrSymbolDemodulate
from py3gpp.nrSymbolModulate import nrSymbolModulate

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ldpc_channel as channel  # noqa: E402
import ldpc_encode as encode  # noqa: E402
import ldpc_model as model  # noqa: E402


def make_desc(bg=2, z=8, kp=None, crc=1, qm=2, e=None, rv=0, ncb=None, layers=None, iter_max=8, region=0, mode=0, tag=1):
    kp = model.INFO_COLS[bg] * z if kp is None else kp
    ncb = model.CODE_COLS[bg] * z if ncb is None else ncb
    e = ncb if e is None else e
    layers = model.LAYERS_MAX[bg] if layers is None else layers
    return model.Descriptor(tag, bg, z, kp, crc, qm, e, rv, ncb, layers, iter_max, region, mode)


def noiseless_cb(desc, rng, py3gpp_rate_match=True):
    payload = rng.integers(0, 2, desc.kp - model.CRC_LENGTHS[desc.crc])
    codeword = encode.encode_cb(payload, desc.bg, desc.z, desc.kp, desc.crc)
    if py3gpp_rate_match:
        assert desc.ncb == model.CODE_COLS[desc.bg] * desc.z
        bits = encode.rate_match(codeword, desc.e, desc.rv, desc.qm)
    else:
        bits = codeword[model.soft_positions(desc)]
    return payload, encode.noiseless_llrs(bits)


def beats(desc):
    return -(-desc.e // 8)


# py3gpp facts


def test_crc_matches_py3gpp():
    rng = np.random.default_rng(1)
    for crc, name in ((1, "16"), (2, "24A"), (3, "24B")):
        for length in (1, 40, 333):
            bits = rng.integers(0, 2, (3, length))
            parity = model.crc_remainder(bits, crc)
            for row, check in zip(bits, parity):
                assert np.array_equal(nrCRCEncode(row, name)[length:, 0], check)
                assert not model.crc_remainder(np.r_[row, check][None, :], crc).any()


def test_py3gpp_set_search_differs_for_small_bg2():
    # nrLDPCEncode 0.6.0 searches k_b * Z >= K with k_b below 10 for BG2 with K <= 640
    assert encode.py3gpp_set(2, 64) == 4 and encode.contained_set(64) == 0
    assert encode.py3gpp_set(2, 36) == 1 and encode.contained_set(36) == 4
    assert all(encode.py3gpp_set(1, z) == encode.contained_set(z) for z in model.lifting_sizes())
    with pytest.raises(ValueError):
        nrLDPCEncode(np.zeros((640, 1)), 2)


@pytest.mark.parametrize("bg,z", [(1, 2), (1, 15), (2, 2), (2, 36), (2, 64), (2, 72), (2, 11)])
def test_encoder_uses_the_set_that_contains_z(bg, z):
    rng = np.random.default_rng(z)
    block = rng.integers(0, 2, model.INFO_COLS[bg] * z)
    codeword = np.r_[block[: 2 * z], encode.ldpc_encode(block, bg, z)]
    valid = [s for s in range(8) if _check_cw(_load_basegraph(s, bg), z, codeword)]
    assert valid == [encode.contained_set(z)]


def test_modulator_and_demapper_match_py3gpp():
    rng = np.random.default_rng(2)
    for qm in (2, 4, 6, 8):
        bits = rng.integers(0, 2, qm * 64)
        reference = nrSymbolModulate(bits, encode.MODULATIONS[qm])
        assert np.allclose(channel.modulate(bits, qm), reference)
        received, n0 = channel.awgn(rng, reference, 12.0)
        llrs = channel.demap(received, qm, n0)
        if qm == 2:
            ratio = llrs / nrSymbolDemodulate(received, "QPSK", n0)
            assert np.allclose(ratio, ratio[0]) and ratio[0] > 0
        if qm == 4:
            # py3gpp's first two 16QAM bits are the linear approximation, the other two are max-log
            py3gpp = nrSymbolDemodulate(received, "16QAM", n0).reshape(-1, 4)
            ours = llrs.reshape(-1, 4)
            assert np.array_equal(np.sign(py3gpp), np.sign(ours))
            ratio = ours[:, 2:] / py3gpp[:, 2:]
            assert np.allclose(ratio, ratio[0, 0])
        noiseless = channel.demap(reference, qm, 1.0)
        assert np.array_equal(noiseless < 0, bits == 1)


# rate recovery


@pytest.mark.parametrize("bg,z,kp", [(1, 2, 44), (1, 24, 500), (2, 13, 100), (2, 384, 3000)])
def test_positions_match_py3gpp_rate_matching(bg, z, kp):
    for rv in range(4):
        for qm in (2, 4, 6, 8):
            desc = make_desc(bg=bg, z=z, kp=kp, qm=qm, rv=rv)
            code = model.derive(desc)
            for e in (qm * 5, (desc.ncb - code.fillers) // qm * qm, 2 * desc.ncb // qm * qm + qm):
                desc = desc.with_fields(e=e)
                labels = np.arange(desc.ncb)
                labels[code.fill_start : code.fill_end] = -1
                selected = nrRateMatchLDPC(labels.reshape(-1, 1), e, rv, encode.MODULATIONS[qm], 1)
                assert np.array_equal(selected, model.soft_positions(desc))


@pytest.mark.parametrize("tbs,rate", [(1000, 0.5), (200, 0.3), (8000, 0.4), (100, 0.2)])
def test_rate_recovery_matches_py3gpp(tbs, rate):
    info = nrDLSCHInfo(tbs, rate)
    z = int(info["Zc"])
    bg = int(info["BGN"])
    kp = int(info["K"] - info["F"])
    rng = np.random.default_rng(tbs)
    for rv in range(4):
        for qm in (2, 4, 6, 8):
            desc = make_desc(bg=bg, z=z, kp=kp, qm=qm, rv=rv)
            code = model.derive(desc)
            for e in (qm * 3, (desc.ncb - code.fillers) // 2 // qm * qm, (desc.ncb - code.fillers) // qm * qm):
                desc = desc.with_fields(e=e)
                soft = rng.integers(-32, 32, e)
                recovered = nrRateRecoverLDPC(soft.astype(float), tbs, rate, rv, encode.MODULATIONS[qm], 1, 1)[:, 0]
                ours = model.combine(np.zeros((1, desc.ncb)), soft[None, :].astype(float), desc, saturate=False)[0]
                filler = np.isinf(recovered)
                assert np.array_equal(np.flatnonzero(filler), np.arange(code.fill_start, code.fill_end))
                assert np.array_equal(recovered[~filler], ours[~filler])
                touched = np.zeros(desc.ncb, dtype=bool)
                touched[model.soft_positions(desc)] = True
                assert not (ours[~touched]).any() and not touched[filler].any()


def reference_combine(stored, soft, desc):
    """Saturating additions one at a time, in the order of the transposition."""
    positions = model.soft_positions(desc)
    values = dict(enumerate(stored))
    symbols = desc.e // desc.qm
    for block in range(0, symbols, 32):
        for row in range(desc.qm):
            for symbol in range(block, min(block + 32, symbols)):
                t = symbol * desc.qm + row
                p = positions[t]
                values[p] = min(max(values[p] + soft[t], -31), 31)
    return np.array([values[p] for p in range(len(stored))])


def test_combining_order_with_repeated_positions():
    # Z = 2, K' = 16, so N - F = 96. With E = 254 soft bit 62 (row 0, symbol 31) and
    # soft bit 1 (row 1, symbol 0) land on position 35, and row 0 is added first.
    desc = make_desc(bg=2, z=2, kp=16, crc=0, qm=2, e=254, mode=model.MODE_COMBINE)
    positions = model.soft_positions(desc)
    assert positions[62] == positions[1] == positions[193] == 35
    stored = np.zeros(desc.ncb, dtype=np.int16)
    stored[35] = 20
    soft = np.zeros(desc.e, dtype=np.int16)
    soft[[1, 62, 193]] = [-31, 31, 5]
    combined = model.combine(stored[None, :], soft[None, :], desc)[0]
    assert combined[35] == 5  # 20 + 31 saturates at 31, - 31 gives 0, + 5
    rng = np.random.default_rng(3)
    for qm in (2, 4, 6, 8):
        for e in (254 // qm * qm, 96 * 3 // qm * qm + qm, 1000 // qm * qm):
            desc = make_desc(bg=2, z=2, kp=16, crc=0, qm=qm, e=e, mode=model.MODE_COMBINE)
            stored = rng.integers(-31, 32, desc.ncb)
            soft = rng.choice([-32, -31, -20, 13, 30, 31], e)
            ours = model.combine(stored[None, :], soft[None, :], desc)[0]
            assert np.array_equal(ours, reference_combine(stored, soft, desc))


def test_harq_region_new_data_and_combine():
    harq = model.Harq()
    rng = np.random.default_rng(4)
    first = make_desc(bg=1, z=40, kp=600, crc=2, qm=6, e=1200, region=100)
    payload, soft = noiseless_cb(first, rng)
    harq.values[:] = 7
    result = model.run_cb(harq, first, soft, beats(first))
    assert result.status == model.STATUS_PASS
    code = model.derive(first)
    words = np.arange(100, 100 + code.region_words)
    assert harq.defined[words].all() and not harq.defined[:100].any() and not harq.defined[words[-1] + 1 :].any()
    assert (harq.values[:100] == 7).all() and (harq.values[words[-1] + 1 :] == 7).all()
    touched = np.zeros(first.ncb, dtype=bool)
    touched[model.soft_positions(first)] = True
    word, lane = model.position_words(first, np.arange(first.ncb))
    values = harq.values[100 + word, lane]
    assert (values[~touched] == 0).all() and (np.abs(values[touched]) == 8).all()
    unused = np.ones((code.region_words, 32), dtype=bool)
    unused[word, lane] = False
    assert (harq.values[words][unused] == 0).all()

    # a second transmission adds 8 more to every position it shares with the first
    second = first.with_fields(rv=2, mode=model.MODE_COMBINE, e=2000, qm=4)
    bits = encode.rate_match(encode.encode_cb(payload, 1, 40, 600, 2), second.e, 2, 4)
    result = model.run_cb(harq, second, encode.noiseless_llrs(bits), beats(second))
    assert result.status == model.STATUS_PASS and np.array_equal(result.payload, payload)
    both = np.zeros(first.ncb, dtype=bool)
    both[np.intersect1d(model.soft_positions(first), model.soft_positions(second))] = True
    values = harq.values[100 + word, lane]
    assert both.any() and (np.abs(values[both]) == 16).all()


# noiseless decoding


NOISELESS = [
    # bg, z, kp, crc
    (1, 2, 44, 0),
    (1, 3, 60, 1),
    (1, 5, 90, 1),
    (1, 7, 154, 2),
    (1, 9, 150, 3),
    (1, 11, 242, 3),
    (1, 13, 250, 1),
    (1, 15, 300, 2),
    (1, 384, 8448, 3),
    (2, 2, 20, 0),
    (2, 6, 40, 1),
    (2, 10, 100, 2),
    (2, 14, 120, 1),
    (2, 18, 180, 3),
    (2, 22, 190, 1),
    (2, 26, 260, 2),
    (2, 30, 250, 3),
    (2, 64, 600, 3),
]


@pytest.mark.parametrize("bg,z,kp,crc", NOISELESS)
def test_noiseless_py3gpp_cbs_pass(bg, z, kp, crc):
    rng = np.random.default_rng(z * bg)
    base = make_desc(bg=bg, z=z, kp=kp, crc=crc)
    code = model.derive(base)
    free = base.ncb - code.fillers
    qms = (2, 4, 6, 8) if z < 384 else (2, 8)
    for index, qm in enumerate(qms):
        rv = (index + z) % 4
        short = int(free * 0.92) // qm * qm if rv else int(free * 0.6) // qm * qm
        for e in (short, (free * 5 // 4) // qm * qm + qm):
            desc = base.with_fields(qm=qm, rv=rv, e=e)
            payload, soft = noiseless_cb(desc, rng)
            results, _ = model.run_stream([(desc, soft, beats(desc))])
            assert results[0].status == model.STATUS_PASS, (qm, rv, e)
            assert results[0].length == len(payload) and np.array_equal(results[0].payload, payload)


@pytest.mark.parametrize("bg,z,kp,ncb_cols", [(1, 8, 150, 30), (2, 24, 200, 20), (1, 12, 264, 60)])
def test_noiseless_limited_buffer(bg, z, kp, ncb_cols):
    rng = np.random.default_rng(5)
    for rv in range(4):
        desc = make_desc(bg=bg, z=z, kp=kp, crc=1, qm=4, rv=rv, ncb=ncb_cols * z - 3, e=ncb_cols * z * 2 // 4 * 4)
        payload, soft = noiseless_cb(desc, rng, py3gpp_rate_match=False)
        results, _ = model.run_stream([(desc, soft, beats(desc))])
        assert results[0].status == model.STATUS_PASS and np.array_equal(results[0].payload, payload)


def test_layer_counts_and_iterations():
    rng = np.random.default_rng(6)
    desc = make_desc(bg=1, z=16, kp=340, crc=1, qm=2, e=(22 + 5 - 2) * 16 - 12, layers=5)
    payload, soft = noiseless_cb(desc, rng)
    results, _ = model.run_stream([(desc, soft, beats(desc))])
    assert results[0].status == model.STATUS_PASS and results[0].iterations == 2
    # a stop rule that can never hold runs to the limit and fails
    noise = rng.integers(-32, 32, desc.e)
    results, _ = model.run_stream([(desc.with_fields(iter_max=3), noise, beats(desc))])
    assert results[0].status == model.STATUS_FAIL and results[0].iterations == 3


# descriptor check and stream errors


def test_every_rejection_rule():
    good = make_desc(bg=1, z=32, kp=600, crc=3, qm=4, e=1000, ncb=1500, layers=10, region=1000)
    assert model.reject_reasons(good) == []
    code = model.derive(good)
    cases = {
        "z": [good.with_fields(z=33), good.with_fields(z=0), good.with_fields(z=416, ncb=9000), good.with_fields(z=385, ncb=9000)],
        "kp_large": [good.with_fields(kp=22 * 32 + 1)],
        "kp_small": [good.with_fields(kp=24), good.with_fields(crc=1, kp=16), good.with_fields(crc=0, kp=0)],
        "qm": [good.with_fields(qm=q, e=q * 120) for q in (1, 3, 5, 7, 9, 15)] + [good.with_fields(qm=0)],
        "e": [good.with_fields(e=0), good.with_fields(e=131068), good.with_fields(e=1002), good.with_fields(qm=8, e=1004)],
        "ncb": [good.with_fields(ncb=code.fill_end), good.with_fields(ncb=66 * 32 + 1), good.with_fields(ncb=0)],
        "layers": [good.with_fields(layers=3), good.with_fields(layers=47), good.with_fields(bg=2, kp=300, layers=43)],
        "iter_max": [good.with_fields(iter_max=0)],
        "region": [good.with_fields(region=model.HARQ_WORDS - code.region_words + 1), good.with_fields(region=65535)],
    }
    for reason, descs in cases.items():
        for desc in descs:
            assert model.reject_reasons(desc) == [reason], (reason, desc)
    assert model.reject_reasons(good.with_fields(z=32), lanes=31) == ["z"]
    accepted = [
        good.with_fields(kp=22 * 32),
        good.with_fields(kp=25),
        good.with_fields(crc=0, kp=1),
        good.with_fields(qm=8, e=131064),
        good.with_fields(qm=2, e=2),
        good.with_fields(ncb=code.fill_end + 1),
        good.with_fields(ncb=66 * 32),
        good.with_fields(layers=4),
        good.with_fields(layers=46),
        good.with_fields(bg=2, kp=300, layers=42),
        good.with_fields(region=model.HARQ_WORDS - code.region_words),
        good.with_fields(z=384, kp=8448, ncb=25344, region=0),
        good.with_fields(z=2, kp=30, ncb=100, region=8142),
    ]
    for desc in accepted:
        assert model.reject_reasons(desc) == [], desc
    assert model.reject_reasons(good.with_fields(z=384, kp=8448, ncb=25344, region=0), lanes=64) == ["z"]


def test_stream_errors_keep_order_and_harq():
    rng = np.random.default_rng(7)
    desc = make_desc(bg=2, z=16, kp=150, crc=1, qm=2, e=400, region=20, tag=10)
    payload, soft = noiseless_cb(desc, rng)
    bad = desc.with_fields(tag=11, layers=3)
    empty = desc.with_fields(tag=12, e=0)
    early = desc.with_fields(tag=13)
    late = desc.with_fields(tag=14)
    again = desc.with_fields(tag=15)
    transactions = [
        (desc, soft, beats(desc)),
        (bad, soft, beats(desc)),
        (empty, [], 0),
        (early, soft[:320], beats(desc) - 10),
        (late, soft, beats(desc) + 1),
        (again, soft, beats(desc)),
    ]
    harq = model.Harq()
    results, harq = model.run_stream(transactions, harq)
    assert [r.tag for r in results] == [10, 11, 12, 13, 14, 15]
    assert [r.status for r in results] == [0, 2, 2, 3, 3, 0]
    assert results[1].iterations == 0 and results[1].length == 0 and results[3].words() == []
    assert np.array_equal(results[5].payload, payload)
    assert results[3].region is None and results[1].region is None
    assert np.array_equal(results[5].region, harq.values[20 : 20 + model.derive(desc).region_words])
    assert harq.defined[20 : 20 + model.derive(desc).region_words].all()
    # a combine into a region left undefined by a length error is refused
    with pytest.raises(ValueError):
        model.run_stream([(early, soft[:8], 1), (desc.with_fields(mode=model.MODE_COMBINE), soft, beats(desc))], harq)


def test_result_words_and_harq_hex():
    result = model.Result(1, 0, 2, 70, np.r_[np.ones(1, dtype=int), np.zeros(63, dtype=int), [1, 0, 1, 0, 0, 0]])
    assert result.words() == [1, 5]
    assert model.Harq.word_hex([-1] + [0] * 30 + [1]) == "04" + "0" * 44 + "3f"


def test_descriptor_job_beats():
    desc = model.Descriptor(0xBEEF, 2, 384, 8448, 3, 8, 131064, 2, 25344, 46, 63, 0xFFFF, 1)
    beat0, beat1 = desc.job_beats()
    assert beat0 == 0xBEEF | 1 << 16 | 1 << 17 | 2 << 18 | 3 << 20 | 8 << 22 | 384 << 26 | 8448 << 35 | 25344 << 49
    assert beat1 == 131064 | 46 << 17 | 63 << 23 | 0xFFFF << 32
    with pytest.raises(ValueError):
        desc.with_fields(layers=64).job_beats()
