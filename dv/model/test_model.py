import itertools
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
import sop_encoder  # noqa: E402
import sop_model as model  # noqa: E402

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
CASE_FILES = sorted(CASES.glob("*.txt"))
NOISELESS_SETS = ("noiseless", "latency", "throughput", "n32_after_n512")


def read_cases(path):
    blocks = []
    lines = [
        line.split("#")[0].strip() for line in Path(path).read_text().splitlines()
    ]
    lines = [line for line in lines if line]
    position = 0
    while position < len(lines):
        tag, desc = lines[position].split()
        assert tag == "J"
        tag, count = lines[position + 1].split()
        assert tag == "L"
        count = int(count)
        beats = [int(x, 16) for x in lines[position + 2 : position + 2 + count]]
        position += 2 + count
        tag, header, payload_count = lines[position].split()
        assert tag == "X"
        payload_count = int(payload_count)
        payload = [int(x, 16) for x in lines[position + 1 : position + 1 + payload_count]]
        position += 1 + payload_count
        blocks.append(dict(desc=int(desc, 16), beats=beats, header=int(header, 16), payload=payload))
    return blocks


def polar_transform(u):
    x = np.array(u, np.uint8)
    step = 1
    while step < len(x):
        for start in range(0, len(x), 2 * step):
            x[start : start + step] ^= x[start + step : start + 2 * step]
        step *= 2
    return x


def unpack_payload(words, k):
    return [(words[j // 64] >> (j % 64)) & 1 for j in range(k)]


def check_positions(k, e, rnti, payload, sent_bits):
    """The model's bit placement and rate recovery reproduce the encoder output."""
    n_log, mode = model.code_params(k, e)
    n = 1 << n_log
    block = list(payload) + model.crc_parity(payload, rnti)
    u = [0] * n
    for leaf, (kind, index) in enumerate(model.leaf_types(k, e)):
        if kind == "payload":
            u[leaf] = block[index]
        elif kind == "crc":
            u[leaf] = block[k + index]
    x = polar_transform(u)
    channel = model.rate_recover([1 - 2 * b for b in sent_bits], k, e)
    pattern = model.interleaver_pattern(n)
    unsent = set()
    if mode == "puncturing":
        unsent = set(pattern[: n - e])
    elif mode == "shortening":
        unsent = set(pattern[e:])
    for position in range(n):
        if position in unsent:
            expected = 0 if mode == "puncturing" else model.LLR_MAX
            assert channel[position] == expected
            if mode == "shortening":
                assert x[position] == 0
        else:
            assert (channel[position] < 0) == bool(x[position]), position


@pytest.mark.parametrize("path", [p for p in CASE_FILES if p.stem in NOISELESS_SETS], ids=lambda p: p.stem)
def test_noiseless_vectors_pass(path):
    for block in read_cases(path):
        fields = model.split_descriptor(block["desc"])
        k, e = fields["k"], fields["e"]
        assert block["header"] & 0x7 == model.STATUS_PASS
        payload = unpack_payload(block["payload"], k)
        llrs = model.llrs_from_beats(block["beats"], e)
        decoded = model.decode_fixed(model.rate_recover(llrs, k, e), k, e, fields["rnti"])
        assert decoded["status"] == model.STATUS_PASS
        assert decoded["payload"] == payload
        check_positions(k, e, fields["rnti"], payload, [1 if x < 0 else 0 for x in llrs])


@pytest.mark.parametrize("path", CASE_FILES, ids=lambda p: p.stem)
def test_vectors_match_model(path):
    blocks = read_cases(path)
    assert blocks
    for block in blocks:
        outcome = model.candidate(block["desc"], block["beats"])
        assert outcome["header"] == block["header"]
        assert outcome["beats"] == block["payload"]


def test_repetition_against_py3gpp():
    rng = np.random.default_rng(3)
    for _ in range(12):
        k = int(rng.integers(1, model.K_MAX + 1))
        n_log, _ = model.code_params(k, model.E_MAX)
        e = int(rng.integers(1 << n_log, model.E_MAX + 1))
        if model.code_params(k, e)[1] != "repetition":
            continue
        rnti = int(rng.integers(0, 1 << 16))
        payload = [int(x) for x in rng.integers(0, 2, k)]
        bits = sop_encoder.encode_repetition(payload, k, e, rnti)
        check_positions(k, e, rnti, payload, bits)
        llrs = gen_cases.noiseless_llrs(rng, bits)
        decoded = model.decode_fixed(model.rate_recover(llrs, k, e), k, e, rnti)
        assert decoded["status"] == model.STATUS_PASS
        assert decoded["payload"] == payload


def test_code_length_against_encoder_rule():
    for k in range(model.K_MIN, model.K_MAX + 1):
        for e in range(k + model.CRC_LEN, model.E_MAX + 1):
            n_log, _ = model.code_params(k, e)
            assert 1 << n_log == sop_encoder.mother_length(k, e), (k, e)


def test_mode_boundaries():
    assert model.code_params(140, 257) == (9, "shortening")
    assert model.code_params(140, 375) == (9, "puncturing")
    assert model.code_params(140, 374) == (9, "shortening")
    assert model.code_params(1, 32) == (5, "repetition")
    assert model.code_params(1, 25) == (5, "shortening")
    assert model.code_params(40, 200) == (8, "puncturing")


def test_crc_leaves_follow_their_payload_bits():
    for k in range(model.K_MIN, model.K_MAX + 1):
        columns = model.crc_columns(k)
        decided = 0
        for kind, index in model.leaf_types(k, 4 * (k + model.CRC_LEN)):
            if kind == "payload":
                decided |= 1 << index
            elif kind == "crc":
                for j in range(k):
                    if (columns[j] >> index) & 1:
                        assert (decided >> j) & 1, (k, index, j)


def test_repetition_saturates_in_arrival_order():
    k, e = 1, 2048
    n_log, mode = model.code_params(k, e)
    assert mode == "repetition" and n_log == 8
    n = 1 << n_log
    llrs = [0] * e
    for copy in range(5):
        llrs[n * copy] = 31
    for copy in range(5, 8):
        llrs[n * copy] = -32
    channel = model.rate_recover(llrs, k, e)
    assert channel[model.interleaver_pattern(n)[0]] == 31


def brute_force_survivors(children):
    ranked = sorted(children, key=lambda child: (child[0], child[1]))
    return {child[1] for child in ranked[: model.LIST_SIZE]}


def test_selection_is_the_smallest_under_the_total_order():
    rng = np.random.default_rng(5)
    for trial in range(2000):
        live = int(rng.integers(1, model.LIST_SIZE + 1))
        orders = sorted(rng.choice(model.LIST_SIZE, live, replace=False))
        children = []
        for slot, order in enumerate(orders):
            metric = int(rng.integers(0, 8 if trial % 2 else model.METRIC_MAX + 1))
            charge = int(rng.integers(0, 128))
            children.append((metric, 2 * order, slot, 0))
            children.append((min(metric + charge, model.METRIC_MAX), 2 * order + 1, slot, 1))
        survivors, order = model._select(children, model.LIST_SIZE)
        assert {child[1] for child in survivors} == brute_force_survivors(children)
        ranks = sorted(range(len(survivors)), key=lambda i: survivors[i][1])
        assert [order[i] for i in ranks] == list(range(len(survivors)))


def test_decoder_trace_selection():
    rng = np.random.default_rng(9)
    for k, e in ((20, 256), (40, 600), (140, 1728)):
        rnti = int(rng.integers(0, 1 << 16))
        payload = [int(x) for x in rng.integers(0, 2, k)]
        bits = sop_encoder.encode_repetition(payload, k, e, rnti)
        soft, _ = gen_cases.qpsk_llrs(rng, bits, 10 * np.log10((k + 24) / e) + 1.0)
        llrs = gen_cases.quantize(soft)
        decoded = model.decode_fixed(model.rate_recover(llrs, k, e), k, e, rnti, trace=True)
        for event in decoded["trace"]:
            if event["kind"] != "payload":
                continue
            children = []
            for path in event["paths"]:
                hard = 1 if path["llr"] < 0 else 0
                charged = min(path["metric"] + abs(path["llr"]), model.METRIC_MAX)
                children.append((path["metric"], 2 * path["order"], 0, hard))
                children.append((charged, 2 * path["order"] + 1, 0, 1 - hard))
                assert (charged, 2 * path["order"] + 1) > (path["metric"], 2 * path["order"])
            expected = sorted(children, key=lambda child: (child[0], child[1]))[: model.LIST_SIZE]
            got = sorted(
                (s["metric"], s["parent_order"], s["bit"]) for s in event["survivors"]
            )
            want = sorted((c[0], c[1] // 2, c[3]) for c in expected)
            assert got == want


def test_float_and_fixed_agree_on_clean_input():
    rng = np.random.default_rng(4)
    k, e = 40, 600
    rnti = 0xBEEF
    payload = [int(x) for x in rng.integers(0, 2, k)]
    bits = sop_encoder.encode_repetition(payload, k, e, rnti)
    llrs = gen_cases.noiseless_llrs(rng, bits)
    fixed = model.decode_fixed(model.rate_recover(llrs, k, e), k, e, rnti)
    floating = model.decode_float(model.rate_recover_float(llrs, k, e), k, e, rnti)
    assert fixed["payload"] == floating["payload"] == payload


@pytest.mark.parametrize(
    "k, e, beat_count, status",
    [
        (0, 100, 13, model.STATUS_BAD_DESC),
        (141, 400, 50, model.STATUS_BAD_DESC),
        (40, 63, 8, model.STATUS_BAD_DESC),
        (1, 2049, 257, model.STATUS_BAD_DESC),
        (20, 0, 0, model.STATUS_BAD_DESC),
        (30, 60, 7, model.STATUS_LEN_ERR),
        (30, 60, 9, model.STATUS_LEN_ERR),
    ],
)
def test_error_results(k, e, beat_count, status):
    desc = model.make_descriptor(k, e, 0x1234, 0xA5A5, reserved=0xFF)
    outcome = model.candidate(desc, [0] * beat_count)
    assert outcome["status"] == status
    assert outcome["beats"] == []
    assert outcome["header"] == status | k << 8 | 0xA5A5 << 48


def test_packet_rule():
    assert not model.has_packet(model.make_descriptor(20, 0, 0, 0))
    assert not model.has_packet(model.make_descriptor(0, 0, 0, 0))
    assert model.has_packet(model.make_descriptor(0, 100, 0, 0))
    assert model.has_packet(model.make_descriptor(20, 60, 0, 0))


def test_lane_decoding_ignores_upper_bits():
    llrs = [-32, -1, 0, 1, 31, 5, -7, 12, 3]
    rng = np.random.default_rng(1)
    beats = gen_cases.pack_beats(rng, llrs)
    assert model.llrs_from_beats(beats, len(llrs)) == llrs


def test_result_layout():
    header = model.result_header(model.STATUS_PASS, 140, 4095, 0xFFFF, cycles=70000)
    assert header == 0xFFFF_FFFF_0FFF_8C00
    words = model.payload_beats([1] + [0] * 63 + [0, 1] + [0] * 74)
    assert words == [1, 2, 0]
    for bits in itertools.product((0, 1), repeat=3):
        assert model.payload_beats(list(bits)) == [bits[0] | bits[1] << 1 | bits[2] << 2]
