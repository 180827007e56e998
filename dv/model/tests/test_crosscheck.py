import os
import sys

import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCDecode import nrCRCDecode
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrLDPCEncode import nrLDPCEncode
from py3gpp.nrPRBS import nrPRBS
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from wz_model import crc, ldpc, rm, scramble, seg, tables, tx  # noqa: E402

MODULATIONS = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def _segmentation(tbs, bg2, crc_type):
    desc = seg.Descriptor(crc_type=crc_type, bg2=bg2, tbs=tbs, qm=2, layers=1, g=1 << 22)
    desc.zc = seg.code_block_geometry(tbs, crc_type, bg2)[6]
    status, sg, _ = seg.validate(desc)
    assert status == seg.ST_OK, hex(status)
    return sg


def _aligned_tbs(rng, bg2, count):
    """Transport block sizes with their TS 38.212 CRC type that pass every check."""
    out = []
    while len(out) < count:
        tbs = int(rng.integers(1, 40000)) * 8
        crc_type = seg.CRC_24A if tbs > 3824 else seg.CRC_16
        c = seg.code_block_geometry(tbs, crc_type, bg2)[1]
        if c > 1 and (tbs + 24) % (8 * c):
            continue
        out.append((tbs, crc_type))
    return out


def test_segmentation_matches_py3gpp():
    rng = np.random.default_rng(10)
    for bg2 in (0, 1):
        for tbs, crc_type in _aligned_tbs(rng, bg2, 60) + [(24, seg.CRC_16), (3824, seg.CRC_16)]:
            sg = _segmentation(tbs, bg2, crc_type)
            ref = getCBSInfo(tbs + seg.tb_crc_length(crc_type), bg2 + 1)
            assert (sg.c, sg.zc, sg.k, sg.f, sg.l_cb) == (ref["C"], ref["Zc"], ref["K"], ref["F"], ref["Lcb"])


def test_code_block_bits_match_py3gpp():
    rng = np.random.default_rng(11)
    for bg2 in (0, 1):
        for tbs, crc_type in _aligned_tbs(rng, bg2, 6):
            sg = _segmentation(tbs, bg2, crc_type)
            tb_bits = rng.integers(0, 2, tbs).astype(np.uint8)
            blocks = tx.code_blocks(tb_bits, crc_type, sg)
            ref = nrCodeBlockSegmentLDPC(tx.tb_with_crc(tb_bits, crc_type).astype(int), bg2 + 1)
            for r, block in enumerate(blocks):
                expected = np.where(ref[:, r] < 0, 0, ref[:, r])
                assert np.array_equal(block, expected)


def test_crc_matches_py3gpp():
    rng = np.random.default_rng(12)
    for length in (1, 8, 30, 331, 8424):
        bits = rng.integers(0, 2, length)
        for name in ("24A", "24B", "16"):
            assert np.array_equal(crc.attach(bits, name), nrCRCEncode(bits, name)[:, 0])
            coded = crc.attach(bits, name)
            coded[int(rng.integers(length))] ^= 1
            _, err = nrCRCDecode(coded, name)
            assert (crc.remainder(coded, name) != 0) == (err != 0)
            assert crc.remainder(crc.attach(bits, name), name) == 0


def test_encoder_matches_py3gpp():
    rng = np.random.default_rng(13)
    # py3gpp picks the set index from K_b Zc, which is only right for BG1 and
    # for BG2 with K_b = 10, so smaller BG2 sizes are checked by syndrome alone.
    for bg2, sizes in ((0, (2, 3, 7, 15, 26, 104, 384)), (1, (72, 144, 208, 384))):
        for zc in sizes:
            k = (10 if bg2 else 22) * zc
            info = rng.integers(0, 2, k)
            ours = tx.buffer_bits(info, bg2, zc)
            assert np.array_equal(ours, nrLDPCEncode(info[:, None], bg2 + 1)[:, 0])
    for zc in (2, 5, 11, 36, 64):
        info = rng.integers(0, 2, 10 * zc)
        cw = ldpc.encode(info, 1, zc)
        assert not ldpc.syndrome(cw.reshape(-1), 1, zc).any()


def test_rate_matching_matches_py3gpp():
    rng = np.random.default_rng(14)
    for bg2, zc, kp in ((0, 384, 8000), (0, 15, 300), (1, 208, 2000), (1, 96, 900)):
        k = (10 if bg2 else 22) * zc
        n = (50 if bg2 else 66) * zc
        info = rng.integers(0, 2, k)
        info[kp:] = 0
        cb_bits = tx.buffer_bits(info, bg2, zc).astype(int)
        marked = cb_bits.copy()
        marked[kp - 2 * zc : k - 2 * zc] = -1
        for rv in range(4):
            for qm in (1, 2, 4, 6, 8):
                e = int(rng.integers(1, 2 * n // qm)) * qm
                k0 = seg.k0_of(bg2, rv, n, n, zc)
                ours = rm.rate_match(cb_bits, e, qm, k0, n, kp - 2 * zc, k - 2 * zc)
                ref = nrRateMatchLDPC(marked[:, None], e, rv, MODULATIONS[qm], 1)
                assert np.array_equal(ours, ref)


def test_rate_recovery_matches_py3gpp():
    rng = np.random.default_rng(15)
    checked = 0
    for tbs, rate in ((8424, 0.5), (1000, 0.3), (20496, 0.8), (2600, 0.7), (400, 0.2)):
        crc_type = seg.CRC_24A if tbs > 3824 else seg.CRC_16
        bg2 = 1 if tbs <= 292 or (tbs <= 3824 and rate <= 0.67) or rate <= 0.25 else 0
        sg = _segmentation(tbs, bg2, crc_type)
        fs, fe = sg.filler_range()
        span = sg.n - (fe - fs)
        for rv in range(4):
            for qm in (2, 4, 8):
                g = int(sg.c * sg.kp / rate * rng.uniform(0.5, 2.5)) // qm * qm
                sizes = seg.block_sizes(g, qm, 1, sg.c)
                if any(e % span == 0 for e in sizes):
                    continue
                llrs = rng.integers(-20, 21, g)
                ref = nrRateRecoverLDPC(llrs.astype(float), tbs, rate, rv, MODULATIONS[qm], 1, sg.c)
                start = 0
                k0 = seg.k0_of(bg2, rv, sg.n, sg.n, sg.zc)
                for r, e in enumerate(sizes):
                    prior = np.zeros(sg.n, dtype=np.int32)
                    soft, _ = rm.recover(llrs[start : start + e], prior, qm, k0, sg.n, fs, fe, sg.zc)
                    start += e
                    expected = ref[:, r].copy()
                    expected[fs:fe] = 0
                    assert np.array_equal(soft, expected)
                    checked += 1
    assert checked > 20


def test_decoder_noiseless_codeword():
    rng = np.random.default_rng(16)
    for bg2, zc in ((0, 384), (0, 2), (0, 52), (1, 384), (1, 3), (1, 120)):
        k = (10 if bg2 else 22) * zc
        n = (50 if bg2 else 66) * zc
        info = rng.integers(0, 2, k).astype(np.uint8)
        if bg2 == 0 or zc >= 72:
            coded = nrLDPCEncode(info[:, None], bg2 + 1)[:, 0]
        else:
            coded = tx.buffer_bits(info, bg2, zc)
        soft = 40 * (1 - 2 * coded.astype(np.int32))
        res = ldpc.decode(soft, (1 << 66) - 1, bg2, zc, k, k, n, 1, seg.ET_OFF, 1, seg.CRC_SEL_NONE)
        assert res.iterations == 1 and res.syn_ok == 1
        assert np.array_equal(res.hard, info)


def test_decoder_agrees_with_py3gpp_at_high_snr():
    rng = np.random.default_rng(17)
    for zc, ebn0 in ((8, 5.0), (16, 5.0), (24, 4.5)):
        k = 22 * zc
        n = 66 * zc
        info = rng.integers(0, 2, k).astype(np.uint8)
        coded = tx.buffer_bits(info, 0, zc)
        e = int(k / 0.6)
        llrs = tx.noisy_llrs(coded[:e], 12.0, tx.sigma_for(12.0, k / e, ebn0), rng)
        llrs = np.maximum(llrs, -127)
        soft = np.zeros(n, dtype=np.int32)
        soft[:e] = llrs
        has_data = sum(1 << j for j in range(-(-e // zc)))
        ours = ldpc.decode(soft, has_data, 0, zc, k, k, n, 12, seg.ET_SYNDROME, 1, seg.CRC_SEL_NONE)
        ref, _ = nrLDPCDecode(soft[:, None].astype(float), 1, 12)
        assert ours.syn_ok == 1
        assert np.array_equal(ours.hard, info)
        assert np.array_equal(ref[:, 0], info)


def test_scrambling_matches_py3gpp():
    for c_init in (0, 1, 0x12345, (1 << 31) - 1):
        assert np.array_equal(scramble.gold(c_init, 3000), nrPRBS(c_init, 3000).astype(np.uint8))


def test_lifting_table_covers_every_size():
    assert len(tables.LIFTING_SIZES) == 51
    assert tables.set_index(384) == 1 and tables.set_index(15) == 7
