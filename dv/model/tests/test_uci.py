import os
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from wz_model import crc, polar, scl, uci, uci_vectors  # noqa: E402


def _code(a, e_uci):
    status, code = uci.validate(a, e_uci)
    assert status == uci.ST_OK, (a, e_uci, hex(status))
    return code


def test_code_parameters():
    # (A, E_UCI): C, A', K, n_PC, n_PC^wm, E_r, N, mode, T, worked by hand from TS 38.212
    cases = {
        (12, 21): (1, 12, 18, 3, 0, 21, 32, polar.RM_SHORTEN, 6),
        (12, 34): (1, 12, 18, 3, 0, 34, 32, polar.RM_REPEAT, 8),
        (12, 256): (1, 12, 18, 3, 1, 256, 256, polar.RM_REPEAT, 23),
        (16, 100): (1, 16, 22, 3, 0, 100, 128, polar.RM_PUNCTURE, 14),
        (20, 140): (1, 20, 31, 0, 0, 140, 128, polar.RM_REPEAT, 17),
        (20, 1024): (1, 20, 31, 0, 0, 1024, 256, polar.RM_REPEAT, 45),
        (64, 2048): (1, 64, 75, 0, 0, 2048, 1024, polar.RM_REPEAT, 64),
        (360, 1087): (1, 360, 371, 0, 0, 1087, 1024, polar.RM_REPEAT, 47),
        (361, 1100): (2, 362, 192, 0, 0, 550, 512, polar.RM_REPEAT, 33),
        (400, 4096): (2, 400, 211, 0, 0, 2048, 1024, polar.RM_REPEAT, 64),
        (1013, 1500): (2, 1014, 518, 0, 0, 750, 1024, polar.RM_SHORTEN, 39),
        (1706, 16384): (2, 1706, 864, 0, 0, 8192, 1024, polar.RM_REPEAT, 128),
        (200, 700): (1, 200, 211, 0, 0, 700, 1024, polar.RM_PUNCTURE, 37),
    }
    for (a, e_uci), expected in cases.items():
        c = _code(a, e_uci)
        got = (c.c, c.a_prime, c.k, c.n_pc, c.n_pc_wm, c.e_r, c.n, c.rm, c.t)
        assert got == expected, ((a, e_uci), got)


def test_validation_order():
    cases = [
        ((11, 0, 3, 5), uci.ST_UCI_SMALL_A),
        ((1707, 0, 0, 0), uci.ST_UCI_BAD_A),
        ((20, 0, 1, 0), uci.ST_UCI_BAD_E),
        ((20, 8193, 0, 0), uci.ST_UCI_BAD_E),
        ((20, 8192, 0, 0), uci.ST_OK),
        ((1013, 16385, 0, 0), uci.ST_OK),
        ((1013, 16386, 0, 0), uci.ST_UCI_BAD_E),
        ((12, 20, 0, 0), uci.ST_UCI_K_GT_E),
        ((12, 21, 0, 0), uci.ST_OK),
        ((1013, 1035, 0, 0), uci.ST_UCI_K_GT_E),
        ((1013, 1036, 0, 0), uci.ST_OK),
        ((20, 30, 8, 0), uci.ST_UCI_K_GT_E),
        ((20, 31, 8, 0), uci.ST_BAD_ALIGN),
        ((20, 31, 0, 0x20001), uci.ST_BAD_ALIGN),
    ]
    for args, expected in cases:
        assert uci.validate(*args)[0] == expected, (args, hex(uci.validate(*args)[0]))
    assert uci.validate(20, 1024, desc_err=True)[0] == uci.ST_DESC_ERR


def test_construction_counts_and_pc_rows():
    for a, e_uci in uci_vectors.CODES:
        c = _code(a, e_uci)
        kinds = polar.construct(c)
        assert (kinds == polar.BIT_INFO).sum() == c.k
        assert (kinds == polar.BIT_PC).sum() == c.n_pc
        blocked = polar.frozen_by_rate_matching(c.n, c.e_r, c.rm)
        assert (kinds[blocked] == polar.BIT_FROZEN).all()
    c = _code(12, 256)
    kinds = polar.construct(c)
    used = [q for q in polar.reliability_below(c.n).tolist() if kinds[q] != polar.BIT_FROZEN]
    weighted = [q for q in used[3:] if kinds[q] == polar.BIT_PC]
    assert len(weighted) == 1 and all(kinds[q] == polar.BIT_PC for q in used[:2])


def test_clean_round_trip():
    rng = np.random.default_rng(20)
    for a, e_uci in ((12, 21), (16, 100), (19, 3000), (20, 80), (361, 1100), (1013, 1500)):
        c = _code(a, e_uci)
        payload = rng.integers(0, 2, a).astype(np.uint8)
        coded = uci.encode_job(payload, c)
        result = uci.decode_job(c, np.where(coded == 0, 50, -50), dtx_threshold=1)
        assert result.status == uci.ST_OK and result.bits_written == a
        assert np.array_equal(result.payload, payload)
        assert result.payload_bytes == np.packbits(payload).tobytes()
        assert all(block.metric == 0 for block in result.blocks)


def test_recovery_sums_at_full_width():
    c = _code(20, 1024)
    rng = np.random.default_rng(21)
    data = rng.integers(-128, 128, c.e_r)
    order = polar.triangle_order(c.e_r)
    where = {int(e): k for k, e in enumerate(order.tolist())}
    for e_index, value in zip((38, 294, 550, 806), (-100, 100, 100, 0)):
        data[where[e_index]] = value
    recovery = polar.Recovery(data & 0xFF, c)
    target = polar.subblock_map(c.n)[38]
    assert recovery.acc[target] == 100 and recovery.llr[target] == 100

    # sequence-order sums of the rate-matched sequence e, with the clamp
    e_values = np.zeros(c.e_r, dtype=np.int64)
    e_values[order] = np.maximum(data, -127)
    y = np.zeros(c.n, dtype=np.int64)
    for k, value in enumerate(e_values.tolist()):
        y[k % c.n] += value
    d = np.zeros(c.n, dtype=np.int64)
    d[polar.subblock_map(c.n)] = y
    assert np.array_equal(recovery.acc, d)
    assert recovery.mag_sum == int(np.abs(np.maximum(data, -127)).sum())


def test_recovery_defaults():
    for a, e_uci, default in ((20, 80, 0), (16, 40, 127)):
        c = _code(a, e_uci)
        recovery = polar.Recovery(np.full(c.e_r, 0x80), c)
        assert (~recovery.written).sum() == c.n - c.e_r
        assert (recovery.llr[~recovery.written] == default).all()
        assert (recovery.llr[recovery.written] == -127).all()


def test_dtx_rule():
    c = _code(20, 1024)
    zero = polar.Recovery(np.zeros(c.e_r, dtype=np.int64), c)
    assert zero.dtx(0) and zero.mag_sum == 0
    data = np.full(c.e_r, 5)
    assert not polar.Recovery(data, c).dtx(5)
    assert polar.Recovery(data, c).dtx(6)
    result = uci.decode_job(c, np.zeros(c.e_r, dtype=np.int64), dtx_threshold=0)
    assert result.status == uci.ST_UCI_DTX and result.blocks[0].result is None
    assert result.payload_bytes == bytes(3)


def test_payload_two_segments_and_early_end():
    c = _code(1013, 2200)
    assert c.filler == 1 and c.payload_bits(0) == 506 and c.payload_bits(1) == 507
    rng = np.random.default_rng(22)
    payload = rng.integers(0, 2, c.a).astype(np.uint8)
    coded = uci.encode_job(payload, c)
    clean = np.where(coded == 0, 40, -40)
    assert np.array_equal(uci.decode_job(c, clean, 1).payload, payload)

    # segment 0 DTX, segment 1 decoded
    llr = clean.copy()
    llr[: c.e_r] = 0
    result = uci.decode_job(c, llr, 1)
    assert result.status == uci.ST_UCI_DTX and result.bits_written == c.a
    assert not result.payload[:506].any() and np.array_equal(result.payload[506:], payload[506:])

    # job ended before segment 1
    result = uci.decode_job(c, clean, 1, end_before=1, end_reason="llr_err")
    assert result.status == uci.ST_UCI_LLR_ERR and result.bits_written == 506
    assert len(result.payload_bytes) == 64 and result.payload_bytes[-1] & 0x3F == 0
    assert result.payload_bytes == np.packbits(payload[:506]).tobytes()
    result = uci.decode_job(c, clean, 1, end_before=0, end_reason="abort")
    assert result.status == uci.ST_ABORTED and result.bits_written == 0 and result.payload_bytes == b""

    # abort after the last segment started: every segment written, still ABORTED
    result = uci.decode_job(c, clean, 1, end_before=c.c, end_reason="abort")
    assert result.status == uci.ST_ABORTED and result.aborted and result.bits_written == c.a
    assert np.array_equal(result.payload, payload)


def test_crc_polynomials():
    # x^6 + x^5 + 1 and x^11 + x^10 + x^9 + x^5 + 1 by long division over GF(2)
    rng = np.random.default_rng(23)
    for name, poly in (("6", 0b1100001), ("11", 0b111000100001)):
        width = poly.bit_length() - 1
        for length in (1, 7, 20, 507):
            bits = rng.integers(0, 2, length)
            value = int("".join(map(str, bits)) + "0" * width, 2)
            while value.bit_length() > width:
                value ^= poly << (value.bit_length() - 1 - width)
            assert crc.remainder(bits, name) == value


def test_decoder_metric_saturates():
    c = _code(64, 2048)
    rng = np.random.default_rng(24)
    recovery = polar.Recovery(rng.integers(0, 256, c.e_r), c)
    result = scl.decode(recovery.llr, polar.construct(c), c.crc_name)
    assert result.saturated_leaves > 0
    assert result.metrics.max() <= scl.PM_MAX
    assert result.offset == scl.PM_MAX and result.metric == scl.PM_MAX


def test_decoder_tie_order_matters():
    """The tie cases of the vectors: reversing the tie rule changes the survivors."""

    class LargerIndexFirst(scl._Decoder):
        @staticmethod
        def _rank(metrics):
            return len(metrics) - 1 - np.argsort(metrics[::-1], kind="stable")

    rng = np.random.default_rng(25)
    changed = 0
    for a, e_uci in ((16, 40), (20, 80), (64, 200)):
        c = _code(a, e_uci)
        kinds = polar.construct(c)
        for _ in range(4):
            llr, _ = uci_vectors.decoder_input(c, "tie", None, rng, 0)
            ours = scl.decode(llr, kinds, c.crc_name)
            other = LargerIndexFirst(llr, kinds, c.crc_name, scl.FixedPoint, scl.LIST_SIZE).run()
            assert ours.boundary_ties > 0
            changed += not np.array_equal(ours.bits, other.bits) or ours.path != other.path
    assert changed > 0


def test_vector_writer_runs():
    with tempfile.TemporaryDirectory() as out:
        count = uci_vectors.write_params(out)
        lines = [line for line in open(os.path.join(out, "params.txt")) if not line.startswith("#")]
        assert len(lines) == count
        rng = np.random.default_rng(26)
        assert uci_vectors.write_cons(out, rng, 2) == len(uci_vectors.CODES) + 2
        kinds = [line for line in open(os.path.join(out, "cons_kinds.txt"))]
        expected = sum(_code(a, e).n // 32 for a, e in uci_vectors.CODES)
        assert len(kinds) >= expected + 2


def test_figure_functions():
    from wz_model import uci_fxp

    assert uci_fxp.loss_blocks("a12_e256", 8.0, 3, 1) == {"fixed": 0, "float": 0}
    assert uci_fxp.loss_blocks("a12_e256", -4.0, 3, 1, decoders=("float",)) == {"float": 3}
    passed, decoded = uci_fxp.dtx_blocks("crc6_a16_e100", 20, 1)
    assert decoded == 20 and 0 <= passed <= decoded
    assert uci_fxp.expected_false_rate(_code(12, 256)) == 1 / 64
    assert abs(uci_fxp.expected_false_rate(_code(20, 1024)) - 8 / 2048) < 1e-4


def test_figure_verdicts():
    """Every figure that cannot be computed is a failure, never a pass."""
    from wz_model import uci_fxp

    names = ["a12_e256"]
    totals = {
        ("a12_e256", 0.0, "fixed"): (5, 10),
        ("a12_e256", 0.0, "float"): (4, 10),
        ("a12_e256", 1.0, "fixed"): (0, 10),
        ("a12_e256", 1.0, "float"): (0, 10),
    }
    verdicts, _ = uci_fxp.loss_report(totals, names, 10)
    assert abs(verdicts["a12_e256"] - 0.05) < 1e-9
    verdicts, _ = uci_fxp.loss_report(totals, names, 20)
    assert verdicts["a12_e256"] is None
    verdicts, _ = uci_fxp.loss_report({key: (0, 10) for key in totals}, names, 10)
    assert verdicts["a12_e256"] is None
    verdicts, _ = uci_fxp.loss_report({}, names, 10)
    assert verdicts["a12_e256"] is None

    pilot = {
        ("a12_e256", 0.5, "fixed"): (50, 100),
        ("a12_e256", 1.0, "fixed"): (5, 100),
        ("a12_e256", 0.5, "float"): (40, 100),
        ("a12_e256", 1.0, "float"): (0, 100),
    }
    points, missing = uci_fxp.sweep_points(pilot)
    assert not missing
    assert points == {("a12_e256", 0.8): {"fixed", "float"}, ("a12_e256", 1.0): {"fixed", "float"}}
    del pilot[("a12_e256", 1.0, "float")]
    assert uci_fxp.sweep_points(pilot)[1] == ["a12_e256 float"]

    code = _code(12, 256)
    low, high = uci_fxp.dtx_band(code, 2000)
    assert low < 2000 / 64 < high
    dtx_names = ["crc6_a12_e256"]
    cases = {
        (low, 2000): True,
        (high, 2000): True,
        (high + 1, 2000): False,
        (max(low - 1, 0), 2000): low == 0,
        (31, 1999): None,
    }
    for (passed, decoded), expected in cases.items():
        verdicts, _ = uci_fxp.dtx_report({"crc6_a12_e256": (passed, decoded, 2000)}, dtx_names)
        assert verdicts["crc6_a12_e256"] is expected, (passed, decoded)
    assert uci_fxp.dtx_report({}, dtx_names)[0]["crc6_a12_e256"] is None


def test_figure_chunks_resume():
    from wz_model import uci_fxp

    with tempfile.TemporaryDirectory() as out:
        log = os.path.join(out, "uci_chunks.txt")
        first = uci_fxp.Runner(1, uci.LLR_SCALE, log)
        totals = uci_fxp.dtx_sweep(first, ["crc6_a16_e100"], 30, 5, chunk=10)
        assert totals["crc6_a16_e100"][1:] == (30, 30) and first.reused == 0
        again = uci_fxp.Runner(1, uci.LLR_SCALE, log, resume=True)
        assert uci_fxp.dtx_sweep(again, ["crc6_a16_e100"], 30, 5, chunk=10) == totals and again.reused == 3
        other = uci_fxp.Runner(1, 8, log, resume=True)
        uci_fxp.dtx_sweep(other, ["crc6_a16_e100"], 10, 5, chunk=10)
        assert other.reused == 0
        with open(log, "a", encoding="ascii") as handle:
            handle.write("dtx crc6_a16_e100 0.000 5\n")
        try:
            uci_fxp.Runner(1, uci.LLR_SCALE, log, resume=True)
        except ValueError:
            pass
        else:
            raise AssertionError("an unparsed chunk line was accepted")
