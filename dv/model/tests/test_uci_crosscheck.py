import os
import sys

import numpy as np
from py3gpp.helper import generate_5g_ranking
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarDecode import nrPolarDecode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from wz_model import crc, polar, scl, uci  # noqa: E402

# Codes that py3gpp covers: no parity-check bits (A >= 20), repetition (E_r >= N,
# so no index is frozen by rate matching), every N from 32 to 1024
REPEAT_CODES = ((20, 32), (20, 70), (20, 140), (20, 1024), (64, 2048), (360, 1088), (400, 4096), (1013, 2200),
                (1706, 16384), (359, 1087))

# Repetition codes with N of 512 or 1024, the only lengths nrPolarDecode takes
DECODER_CODES = ((360, 1088), (64, 2048), (400, 4096), (1013, 2200))


def _code(a, e_uci):
    status, code = uci.validate(a, e_uci)
    assert status == uci.ST_OK
    return code


def test_repeat_codes_cover_every_length():
    codes = [_code(a, e) for a, e in REPEAT_CODES]
    assert all(c.rm == polar.RM_REPEAT and c.n_pc == 0 for c in codes)
    assert {c.n for c in codes} == {32, 64, 128, 256, 512, 1024}


def test_crc6_crc11_match_py3gpp():
    """CRC6 and CRC11 attachment against nrCRCEncode."""
    rng = np.random.default_rng(30)
    for length in (1, 6, 12, 19, 20, 64, 181, 507, 853):
        bits = rng.integers(0, 2, length)
        for name in ("6", "11"):
            assert np.array_equal(crc.attach(bits, name), nrCRCEncode(bits, name)[:, 0])


def test_construction_matches_py3gpp_on_repeat_codes():
    """Information positions against generate_5g_ranking, which knows neither
    rate-matching freezing nor parity-check bits."""
    for a, e_uci in REPEAT_CODES:
        c = _code(a, e_uci)
        _, info = generate_5g_ranking(c.k, c.n)
        assert np.array_equal(np.flatnonzero(polar.construct(c) == polar.BIT_INFO), info)


def test_encoder_matches_py3gpp():
    """Whole encoder on repetition codes, and the transform alone for any u
    (with K = N every index carries a bit, so nrPolarEncode returns u G_N)."""
    rng = np.random.default_rng(31)
    for a, e_uci in REPEAT_CODES:
        c = _code(a, e_uci)
        bits = rng.integers(0, 2, c.k)
        assert np.array_equal(polar.encode(bits, c), nrPolarEncode(bits, c.e_r, nmax=c.log_n, iil=False))
    for log_n in range(5, 11):
        u = rng.integers(0, 2, 1 << log_n)
        assert np.array_equal(polar.polar_transform(u), nrPolarEncode(u, 1 << log_n, nmax=log_n, iil=False))


def test_rate_matching_matches_py3gpp():
    """Sub-block interleaving and repetition against nrRateMatchPolar, which
    has neither puncturing, shortening nor the triangular interleaver. The
    interleaver of every N is checked through E = N; the triangle is left to
    the transcription."""
    rng = np.random.default_rng(32)
    for a, e_uci in REPEAT_CODES:
        c = _code(a, e_uci)
        d = rng.integers(0, 2, c.n)
        e_bits = d[polar.subblock_map(c.n)[polar.selection_map(c.n, c.e_r, c.rm)]]
        assert np.array_equal(e_bits, nrRateMatchPolar(d, c.k, c.e_r))
        rate_matched = polar.rate_match(d, c)
        assert np.array_equal(rate_matched, e_bits[polar.triangle_order(c.e_r)])
    for log_n in range(5, 11):
        n = 1 << log_n
        d = rng.integers(0, 2, n)
        assert np.array_equal(d[polar.subblock_map(n)], nrRateMatchPolar(d, 0, n))


def test_rate_recovery_matches_py3gpp():
    """Full-width sums of repetition codes against nrRateRecoverPolar with
    repetitions kept. The model takes memory (triangle) order, py3gpp the
    sequence e, so the model's triangle order maps one onto the other."""
    rng = np.random.default_rng(33)
    for a, e_uci in REPEAT_CODES:
        c = _code(a, e_uci)
        e_values = rng.integers(-127, 128, c.e_r)
        memory = e_values[polar.triangle_order(c.e_r)]
        recovery = polar.Recovery(memory & 0xFF, c)
        reference = nrRateRecoverPolar(e_values.astype(np.float64), c.k, c.n, discardRepetition=False)
        assert np.array_equal(recovery.acc, reference)
        assert recovery.written.all()


def _float_llrs(c, rng, ebn0_db):
    payload = rng.integers(0, 2, c.a).astype(np.uint8)
    segment = uci.segment_bits(payload, c)[0]
    coded = polar.rate_match(polar.encode(segment, c), c)
    if ebn0_db is None:
        llr = 4.0 * (1.0 - 2.0 * coded)
    else:
        _, llr = uci.channel_bytes(coded, ebn0_db + 10 * np.log10(c.k / c.e_r), rng)
    soft = np.zeros(c.n)
    np.add.at(soft, polar.positions(c), llr)
    return segment, soft


def test_sc_core_matches_py3gpp_bit_for_bit():
    """The decoder's tree with list 1 and min-sum arithmetic against
    nrPolarDecode (a min-sum SC decoder) on noisy blocks, every bit equal."""
    rng = np.random.default_rng(34)
    for a, e_uci in DECODER_CODES:
        c = _code(a, e_uci)
        kinds = polar.construct(c)
        for ebn0_db in (-2.0, 0.0, 1.0):
            _, soft = _float_llrs(c, rng, ebn0_db)
            ours = scl.decode_float(soft, kinds, c.crc_name, list_size=1, arithmetic=scl.MinSum)
            reference = nrPolarDecode(soft, c.k, c.e_r, 8, nmax=c.log_n, iil=False, CRClen=11)
            assert np.array_equal(ours.bits, reference), (a, e_uci, ebn0_db)


def test_float_scl_against_py3gpp():
    """Floating-point CA-SCL, list 8, against nrPolarDecode: clean blocks give
    the sent bits in both, and on moderately noisy blocks every block that SC
    decodes is decoded to the same bits by the list decoder."""
    rng = np.random.default_rng(35)
    sc_right = list_right = 0
    for a, e_uci in DECODER_CODES:
        c = _code(a, e_uci)
        kinds = polar.construct(c)
        for ebn0_db in (None, 1.5, 1.5, 2.5):
            sent, soft = _float_llrs(c, rng, ebn0_db)
            ours = scl.decode_float(soft, kinds, c.crc_name)
            reference = nrPolarDecode(soft, c.k, c.e_r, 8, nmax=c.log_n, iil=False, CRClen=11)
            if ebn0_db is None:
                assert np.array_equal(reference, sent) and np.array_equal(ours.bits, sent) and ours.crc_ok
            if np.array_equal(reference, sent):
                sc_right += 1
                assert np.array_equal(ours.bits, reference), (a, e_uci, ebn0_db)
            list_right += np.array_equal(ours.bits, sent)
    assert sc_right >= len(DECODER_CODES) + 2 and list_right >= sc_right


def test_bit_exact_decoder_on_clean_blocks():
    """The bit-exact decoder against the floating-point one and py3gpp on
    clean repetition blocks."""
    rng = np.random.default_rng(36)
    for a, e_uci in DECODER_CODES:
        c = _code(a, e_uci)
        kinds = polar.construct(c)
        sent, soft = _float_llrs(c, rng, None)
        fixed = scl.decode(np.clip(np.round(soft * 8), -127, 127), kinds, c.crc_name)
        reference = nrPolarDecode(soft, c.k, c.e_r, 8, nmax=c.log_n, iil=False, CRClen=11)
        assert np.array_equal(fixed.bits, sent) and np.array_equal(reference, sent) and fixed.crc_ok
        assert fixed.metric == 0
