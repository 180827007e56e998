import importlib
import os
import struct
import sys
import tempfile

import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCEncode import nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from wz_model import dl, gen_dl, ldpc, seg, tables  # noqa: E402

# nrRateMatchLDPC asserts one layer, so E_r is computed here and the per-block
# routine of the same module is called directly.
_rate_match_block = importlib.import_module("py3gpp.nrRateMatchLDPC")._rateMatch

CRC_NAMES = {seg.CRC_24A: "24A", seg.CRC_16: "16"}
MODULATIONS = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def _descriptor(tbs, bg2=0, qm=2, layers=1, rv=0, g=None, crc_type=None, lbrm=0, nref=0, rate=0.5):
    if crc_type is None:
        crc_type = seg.CRC_24A if tbs > 3824 else seg.CRC_16
    geometry = seg.code_block_geometry(tbs, crc_type, bg2)
    c, kp, zc = geometry[1], geometry[4], geometry[6]
    unit = qm * layers
    if g is None:
        g = max(unit * c, int(c * kp / rate) // unit * unit)
    return dl.DlDescriptor(
        tag=0x55,
        crc_type=crc_type,
        bg2=bg2,
        lbrm=lbrm,
        rv=rv,
        qm=qm,
        layers=layers,
        zc=zc,
        tbs=tbs,
        g=g,
        nref=nref,
        payload_addr=0x5000_0000,
        out_addr=0x6000_0000,
        cookie=0x1234_5678_9ABC_DEF0,
    )


def _payload(rng, desc):
    return rng.integers(0, 256, desc.tbs // 8, dtype=np.uint8).tobytes()


def _py3gpp_coded(desc, payload, long_tb=False, algo="sionna"):
    """Coded bits of a job built from py3gpp (no LBRM).

    nrCRCEncode takes minutes on a 1.28 Mbit transport block, so with long_tb the TB
    CRC is attached by the model, whose CRC24A is checked against py3gpp on shorter
    inputs. Everything after the TB CRC still comes from py3gpp.
    """
    bits = np.unpackbits(np.frombuffer(payload, dtype=np.uint8)).astype(int)
    if long_tb:
        bits = dl.tx.tb_with_crc(bits, desc.crc_type).astype(int)
    elif desc.crc_type in CRC_NAMES:
        bits = nrCRCEncode(bits, CRC_NAMES[desc.crc_type])[:, 0]
    blocks = nrCodeBlockSegmentLDPC(bits, desc.bg2 + 1)
    coded = nrLDPCEncode(blocks, desc.bg2 + 1, algo=algo)
    n, c = coded.shape
    zc = n // (50 if desc.bg2 else 66)
    factors = seg.RV_FACTORS[bool(desc.bg2)]
    k0 = factors[desc.rv] * zc
    unit = desc.qm * desc.layers
    g_prime = desc.g // unit
    out = []
    for r in range(c):
        e = unit * (g_prime // c if r < c - g_prime % c else -(-g_prime // c))
        out.append(_rate_match_block(coded[:, r], e, k0, n, desc.qm))
    return np.concatenate(out).astype(np.uint8)


def _check_against_py3gpp(desc, rng, **options):
    payload = _payload(rng, desc)
    res = dl.run_job(0, desc, payload)
    assert res.status == seg.ST_OK, hex(res.status)
    assert res.blocks_written == len(res.block_bits)
    ref = _py3gpp_coded(desc, payload, **options)
    assert len(ref) == desc.g
    assert res.coded == np.packbits(ref).tobytes()
    return res


# PY3GPP CROSS-CHECKS


def test_tb_and_block_crcs_match_py3gpp():
    rng = np.random.default_rng(30)
    for tbs, bg2 in ((40016, 0), (2000, 1), (8192, 0)):
        desc = _descriptor(tbs, bg2)
        payload = _payload(rng, desc)
        status, sg, _ = dl.validate(desc)
        assert status == seg.ST_OK
        bits = dl.payload_bits(payload, tbs)
        ref_tb = nrCRCEncode(bits.astype(int), CRC_NAMES[desc.crc_type])[:, 0]
        ref_blocks = nrCodeBlockSegmentLDPC(ref_tb, bg2 + 1)
        ours = dl.tx.code_blocks(bits, desc.crc_type, sg)
        assert len(ours) == ref_blocks.shape[1] == sg.c
        for r, block in enumerate(ours):
            assert np.array_equal(block, np.where(ref_blocks[:, r] < 0, 0, ref_blocks[:, r]))


def test_every_qm_graph_and_rv_match_py3gpp():
    rng = np.random.default_rng(31)
    checked = 0
    for bg2, tbs in ((0, 8192), (0, 20496), (1, 2000), (1, 3240)):
        for qm in (1, 2, 4, 6, 8):
            for rv in range(4):
                desc = _descriptor(tbs, bg2, qm=qm, rv=rv, rate=float(rng.uniform(0.3, 0.9)))
                _check_against_py3gpp(desc, rng)
                checked += 1
    assert checked == 80


def test_layers_match_py3gpp_block_routine():
    rng = np.random.default_rng(32)
    for layers, qm in ((2, 4), (3, 6), (4, 8), (4, 2)):
        desc = _descriptor(20496, 0, qm=qm, layers=layers, rv=int(rng.integers(4)), rate=0.6)
        res = _check_against_py3gpp(desc, rng)
        assert all(len(b) % (qm * layers) == 0 for b in res.block_bits)


def test_one_layer_matches_whole_rate_matcher():
    rng = np.random.default_rng(33)
    desc = _descriptor(20496, 0, qm=6, rv=2, rate=0.7)
    payload = _payload(rng, desc)
    res = dl.run_job(0, desc, payload)
    bits = nrCRCEncode(np.unpackbits(np.frombuffer(payload, dtype=np.uint8)).astype(int), "24A")[:, 0]
    coded = nrLDPCEncode(nrCodeBlockSegmentLDPC(bits, 1), 1)
    ref = nrRateMatchLDPC(coded, desc.g, desc.rv, MODULATIONS[desc.qm], 1)
    assert res.coded == np.packbits(ref.astype(np.uint8)).tobytes()


def test_repetition_matches_py3gpp():
    rng = np.random.default_rng(34)
    for bg2, tbs, g, qm, rv in ((1, 1000, 6000, 2, 0), (0, 1000, 8000, 4, 2), (1, 3000, 24000, 1, 3)):
        desc = _descriptor(tbs, bg2, qm=qm, rv=rv, g=g)
        status, sg, _ = dl.validate(desc)
        fs, fe = sg.filler_range()
        assert min(sg.e) > sg.ncb - (fe - fs)
        _check_against_py3gpp(desc, rng)


def test_zc2_bg2_filler_crc_none_matches_py3gpp():
    rng = np.random.default_rng(35)
    for g, qm, rv in ((40, 2, 0), (36, 1, 1), (64, 4, 2), (96, 8, 3)):
        desc = _descriptor(8, 1, qm=qm, rv=rv, g=g, crc_type=seg.CRC_NONE)
        status, sg, _ = dl.validate(desc)
        assert status == seg.ST_OK and sg.zc == 2 and sg.f == 12
        # The default encoder of py3gpp fails for K_b below 10, so its second
        # algorithm is used, which picks the right set for Zc 2.
        _check_against_py3gpp(desc, rng, algo="thangaraj")


def test_single_block_crc16_matches_py3gpp():
    rng = np.random.default_rng(36)
    for bg2, tbs in ((0, 3824), (1, 1000), (1, 3816)):
        desc = _descriptor(tbs, bg2, crc_type=seg.CRC_16, qm=4, rv=1)
        _, sg, _ = dl.validate(desc)
        assert sg.c == 1 and sg.l_cb == 0
        _check_against_py3gpp(desc, rng)


def test_152_blocks_match_py3gpp():
    rng = np.random.default_rng(37)
    desc = _descriptor(1277992, 0, qm=8, layers=4, g=152 * 32 * 70 + 32 * 9)
    res = _check_against_py3gpp(desc, rng, long_tb=True, algo="thangaraj")
    assert len(res.block_bits) == 152 and res.record[3] == 152


def test_odd_e_qm1_matches_py3gpp():
    rng = np.random.default_rng(38)
    for tbs, bg2, g in ((1000, 1, 3001), (5000, 0, 9999)):
        desc = _descriptor(tbs, bg2, qm=1, g=g)
        res = _check_against_py3gpp(desc, rng)
        assert len(res.block_bits[-1]) % 2 == 1
        assert len(res.coded) == -(-g // 8)
        assert res.coded[-1] & ((1 << (8 - g % 8)) - 1) == 0


def test_encoder_codewords_match_py3gpp():
    rng = np.random.default_rng(39)
    cases = (
        (0, 384, "sionna"),
        (0, 2, "sionna"),
        (0, 104, "sionna"),
        (1, 384, "sionna"),
        (1, 2, "thangaraj"),
        (1, 144, "sionna"),
    )
    for bg2, zc, algo in cases:
        k = (10 if bg2 else 22) * zc
        info = rng.integers(0, 2, k).astype(np.uint8)
        cw = dl.block_codeword(info, bg2, zc).reshape(-1)
        ref = nrLDPCEncode(info[:, None].astype(int), bg2 + 1, algo=algo)[:, 0]
        assert np.array_equal(cw[2 * zc :], ref)
        assert np.array_equal(cw[: 2 * zc], info[: 2 * zc])


# LIMITED-BUFFER RATE MATCHING
# py3gpp fixes Ncb to N, so LBRM is checked against a direct transcription of the
# bit selection and interleaving loops of TS 38.212 clauses 5.4.2.1 and 5.4.2.2.


def _selection_loop(d, e, k0, ncb, filler):
    out = []
    j = 0
    while len(out) < e:
        position = (k0 + j) % ncb
        if position not in filler:
            out.append(d[position])
        j += 1
    return out


def _interleave_loop(selected, qm):
    e = len(selected)
    out = [0] * e
    for j in range(e // qm):
        for i in range(qm):
            out[i + j * qm] = selected[i * (e // qm) + j]
    return out


def _lbrm_reference(desc, payload):
    bits = np.unpackbits(np.frombuffer(payload, dtype=np.uint8)).astype(int)
    if desc.crc_type in CRC_NAMES:
        bits = nrCRCEncode(bits, CRC_NAMES[desc.crc_type])[:, 0]
    blocks = nrCodeBlockSegmentLDPC(bits, desc.bg2 + 1)
    coded = nrLDPCEncode(blocks, desc.bg2 + 1)
    n, c = coded.shape
    zc = n // (50 if desc.bg2 else 66)
    ncb = min(n, desc.nref)
    k0 = (seg.RV_FACTORS[bool(desc.bg2)][desc.rv] * ncb // n) * zc
    unit = desc.qm * desc.layers
    g_prime = desc.g // unit
    out = []
    for r in range(c):
        e = unit * (g_prime // c if r < c - g_prime % c else -(-g_prime // c))
        d = coded[:, r]
        filler = set(np.flatnonzero(d[:ncb] < 0).tolist())
        out.extend(_interleave_loop(_selection_loop(d, e, k0, ncb, filler), desc.qm))
    return np.array(out, dtype=np.uint8)


def test_lbrm_matches_direct_formula():
    rng = np.random.default_rng(40)
    cases = (
        dict(tbs=8192, bg2=0, nref=12000, g=10400, qm=2, rv=0),
        dict(tbs=8192, bg2=0, nref=12000, g=10400, qm=2, rv=3),
        dict(tbs=3000, bg2=1, nref=4000, g=6000, qm=2, rv=3),
        dict(tbs=40016, bg2=0, nref=25344 // 2, g=60000, qm=6, rv=1, layers=2),
        dict(tbs=1000, bg2=1, nref=1500, g=4000, qm=4, rv=2),
    )
    for case in cases:
        case = dict(case)
        layers = case.pop("layers", 1)
        desc = _descriptor(case.pop("tbs"), case.pop("bg2"), lbrm=1, layers=layers, **case)
        status, sg, _ = dl.validate(desc)
        assert status == seg.ST_OK and sg.ncb < sg.n
        payload = _payload(rng, desc)
        res = dl.run_job(0, desc, payload)
        assert res.coded == np.packbits(_lbrm_reference(desc, payload)).tobytes()


def test_lbrm_below_k_is_rejected():
    desc = _descriptor(1000, 1, lbrm=1, nref=100)
    assert dl.validate(desc)[0] == seg.ST_BAD_NCB


# ERROR OUTCOMES


def _record(res):
    word0, word1, word2, word3, cookie, word6, word7 = struct.unpack("<4IQ2I", res.record)
    return {
        "tag": word0 & 0xFFFF,
        "status": (word0 >> 16) & 0xFF,
        "c": word0 >> 24,
        "blocks": word1 & 0xFF,
        "abort_seen": (word1 >> 16) & 1,
        "index": word2 >> 16,
        "reserved": (word1 >> 17, word2 & 0xFFFF, word3, word6, word7),
        "cookie": cookie,
    }


def test_descriptor_error_record():
    desc = _descriptor(8192)
    res = dl.run_job(7, desc, b"", dl.DlEvents(desc_err=True))
    rec = _record(res)
    assert (rec["tag"], rec["status"], rec["c"], rec["blocks"], rec["cookie"]) == (0, 1, 0, 0, 0)
    assert rec["index"] == 7 and not res.coded and not res.payload_read


def test_every_validation_code():
    good = _descriptor(1000, crc_type=seg.CRC_16, qm=2, g=4000)
    cases = [
        (dict(crc_type=3), seg.ST_BAD_CRC_TYPE, 0),
        (dict(crc_type=seg.CRC_24A), seg.ST_BAD_CRC_TYPE, 0),
        (dict(tbs=1004), seg.ST_BAD_TBS, 0),
        (dict(tbs=0), seg.ST_BAD_TBS, 0),
        (dict(tbs=8456, crc_type=seg.CRC_NONE, zc=384), seg.ST_BAD_TBS, 0),
        (dict(zc=52), seg.ST_BAD_ZC, 1),
        (dict(tbs=10000, crc_type=seg.CRC_24A, zc=240), seg.ST_BAD_SEG_ALIGN, 2),
        (dict(tbs=600376, crc_type=seg.CRC_24A, bg2=1, zc=384, g=600000), seg.ST_TOO_MANY_CB, 158),
        (dict(qm=3), seg.ST_BAD_QM, 1),
        (dict(layers=5), seg.ST_BAD_LAYERS, 1),
        (dict(g=4001), seg.ST_BAD_G, 1),
        (dict(g=0), seg.ST_BAD_G, 1),
        (dict(lbrm=1, nref=1000), seg.ST_BAD_NCB, 1),
        (dict(payload_addr=0x5000_0008), seg.ST_BAD_ALIGN, 1),
        (dict(out_addr=0x6000_0004), seg.ST_BAD_ALIGN, 1),
    ]
    for changes, status, c_field in cases:
        desc = dl.DlDescriptor(**{**good.__dict__, **changes})
        res = dl.run_job(3, desc, bytes(2000))
        rec = _record(res)
        assert (rec["status"], rec["c"], rec["blocks"]) == (status, c_field, 0), (changes, rec)
        assert rec["tag"] == good.tag and rec["cookie"] == good.cookie and not res.coded
    dup = dl.run_job(1, good, bytes(125), tags_in_table=(good.tag,))
    assert _record(dup)["status"] == seg.ST_DUP_TAG


def test_dup_tag_skips_descriptor_errors():
    good = _descriptor(1000, crc_type=seg.CRC_16, g=4000)
    payloads = [bytes(125)] * 3
    results = dl.run([good, good, good], payloads, {0: dl.DlEvents(desc_err=True)})
    assert [r.status for r in results] == [seg.ST_DESC_ERR, seg.ST_OK, seg.ST_DUP_TAG]


def test_payload_error_stops_before_first_block_touching_the_beat():
    rng = np.random.default_rng(41)
    desc = _descriptor(40016, 0, qm=8, g=60000)
    _, sg, _ = dl.validate(desc)
    payload = _payload(rng, desc)
    full = dl.run_job(0, desc, payload)
    straddle = gen_dl.straddling_beat(sg, desc.tbs, 2)
    first, last = dl.block_beats(sg, desc.tbs, 2)
    assert straddle == first and dl.block_beats(sg, desc.tbs, 1)[1] == straddle
    res = dl.run_job(0, desc, payload, dl.DlEvents(payload_errors=(straddle,)))
    assert res.status == dl.ST_PAYLOAD_ERR and res.blocks_written == 1
    assert res.coded == dl.pack_bits(full.block_bits[0])
    inner = dl.run_job(0, desc, payload, dl.DlEvents(payload_errors=(first + 1,)))
    assert inner.blocks_written == 2
    assert dl.run_job(0, desc, payload, dl.DlEvents(payload_errors=(0,))).coded == b""


def test_output_error_writes_every_block():
    rng = np.random.default_rng(42)
    desc = _descriptor(20496, 0, qm=4, g=40000)
    payload = _payload(rng, desc)
    full = dl.run_job(0, desc, payload)
    res = dl.run_job(0, desc, payload, dl.DlEvents(out_error_addr=desc.out_addr + 2000))
    assert res.status == seg.ST_OUTPUT_ERR and res.blocks_written == 3 and res.coded == full.coded


def test_completion_write_error_keeps_the_record():
    desc = _descriptor(8192)
    payload = bytes(1024)
    plain = dl.run_job(2, desc, payload)
    res = dl.run_job(2, desc, payload, dl.DlEvents(cmpl_write_error=True))
    assert res.halted and res.record == plain.record and res.coded == plain.coded


def test_abort_before_block_n():
    rng = np.random.default_rng(43)
    desc = _descriptor(40016, 0, qm=2, g=48000)
    payload = _payload(rng, desc)
    full = dl.run_job(0, desc, payload)
    for n in range(5):
        res = dl.run_job(0, desc, payload, dl.DlEvents(abort_before=n))
        rec = _record(res)
        assert (rec["status"], rec["blocks"], rec["abort_seen"]) == (seg.ST_ABORTED, n, 1)
        expect = dl.pack_bits(np.concatenate(full.block_bits[:n])) if n else b""
        assert res.coded == expect
    late = dl.run_job(0, desc, payload, dl.DlEvents(abort_before=5))
    assert _record(late)["status"] == seg.ST_ABORTED and late.coded == full.coded
    both = dl.run_job(0, desc, payload, dl.DlEvents(abort_before=3, payload_errors=(2,)))
    assert _record(both)["status"] == dl.ST_PAYLOAD_ERR
    rejected = dl.run_job(0, dl.DlDescriptor(**{**desc.__dict__, "qm": 3}), payload, dl.DlEvents(abort_before=0))
    assert _record(rejected)["status"] == seg.ST_BAD_QM and _record(rejected)["abort_seen"] == 1


def test_descriptor_layout():
    desc = _descriptor(8192, 1, qm=6, layers=3, rv=2, lbrm=1, nref=9000)
    raw = desc.pack()
    assert len(raw) == 64
    word0, zc, tbs, g, nref = struct.unpack_from("<5I", raw)
    assert word0 == 0x55 | 0 << 16 | 1 << 18 | 1 << 19 | 2 << 21 | 6 << 24 | 3 << 28
    assert (zc, tbs, g, nref) == (desc.zc, 8192, desc.g, 9000)
    assert struct.unpack_from("<3Q", raw, 0x20) == (desc.payload_addr, desc.out_addr, 0)
    assert struct.unpack_from("<Q", raw, 0x38)[0] == desc.cookie


def test_encoder_output_is_a_codeword():
    rng = np.random.default_rng(44)
    for bg2, zc in ((0, 7), (1, 15), (1, 2)):
        k = (10 if bg2 else 22) * zc
        cw = dl.block_codeword(rng.integers(0, 2, k).astype(np.uint8), bg2, zc)
        assert not ldpc.syndrome(cw.reshape(-1), bg2, zc).any()
    assert tables.set_index(2) == 0


# GENERATOR


def test_every_dl_test_builds():
    with tempfile.TemporaryDirectory() as scratch:
        for name in gen_dl.TESTS:
            out = os.path.join(scratch, name)
            gen_dl.build(name, 1).write(out)
            for required in ("config.txt", "mem_init.txt", "stream.txt", "expect.txt", "dl_jobs.txt"):
                assert os.path.exists(os.path.join(out, required)), (name, required)


def test_loopback_decodes_the_payload():
    run = gen_dl.build("dl_loopback", 2)
    _, results, _, _ = run.top.evaluate()
    assert len(results) == len(run.descriptors) == 2
    for up, payload in zip(results, run.payloads):
        assert up.status == seg.ST_OK and up.hard_bytes[: len(payload)] == payload


def test_abort_hold_counts_whole_blocks():
    run = gen_dl.build("dl_abort", 1)
    results = run.evaluate()
    desc = run.descriptors[2]
    _, sg, _ = dl.validate(desc)
    beats = dict(run.aborts)[2]
    assert dl.block_beats(sg, desc.tbs, 1)[1] < beats <= dl.block_beats(sg, desc.tbs, 2)[1]
    assert results[2].blocks_written == 2 and results[0].blocks_written == 0
    assert results[0].outcomes == [(0, seg.ST_ABORTED), (1, seg.ST_ABORTED)]
    assert results[0].payload_read


def test_held_payload_error_stops_before_the_late_block():
    run = gen_dl.build("dl_payload_err_held", 1)
    results = run.evaluate()
    desc = run.descriptors[0]
    _, sg, _ = dl.validate(desc)
    job, failed, last = run.error_requests[0]
    assert (job, failed) == (0, dl.block_beats(sg, desc.tbs, 5)[0] + 1)
    assert last == dl.block_beats(sg, desc.tbs, 5)[1]
    assert results[0].status == dl.ST_PAYLOAD_ERR and results[0].blocks_written == 5
    assert len(results[0].coded) == -(-results[0].block_ends[4] // 8)
    assert all(res.status == seg.ST_OK for res in results[1:])
    with tempfile.TemporaryDirectory() as scratch:
        run.write(scratch)
        with open(os.path.join(scratch, "config.txt"), encoding="ascii") as handle:
            config = handle.read().splitlines()
    assert f"dl_error_before_request 0 {failed} {last}" in config
    assert "sys_w_ready_pct 10" in config


def test_abort_drops_failed_beats_of_blocks_not_started():
    rng = np.random.default_rng(45)
    desc = _descriptor(40016, 0, qm=2, g=48000)
    _, sg, _ = dl.validate(desc)
    payload = _payload(rng, desc)
    failed = dl.block_beats(sg, desc.tbs, 2)[0] + 1
    assert dl.payload_stop(sg, desc.tbs, (failed,)) == 2

    def outcomes(abort_before, beat=failed):
        events = dl.DlEvents(abort_before=abort_before, abort_window=True, payload_errors=(beat,))
        return dl.run_job(0, desc, payload, events).outcomes

    # Failed block past every block that can be written: ABORTED only
    assert outcomes(0) == [(0, seg.ST_ABORTED), (1, seg.ST_ABORTED)]

    # Failed block right after the last block written: either status
    assert outcomes(1) == [(1, seg.ST_ABORTED), (2, dl.ST_PAYLOAD_ERR), (2, seg.ST_ABORTED)]
    assert outcomes(2) == [(2, dl.ST_PAYLOAD_ERR), (2, seg.ST_ABORTED)]

    # A failed beat that returned before the abort still stops the job at its block
    assert outcomes(4) == [(2, dl.ST_PAYLOAD_ERR), (2, seg.ST_ABORTED)]
    straddle = gen_dl.straddling_beat(sg, desc.tbs, 2)
    assert outcomes(1, straddle) == [(1, dl.ST_PAYLOAD_ERR), (1, seg.ST_ABORTED)]

    # The record carries the nominal outcome and the coded bits of its blocks
    events = dl.DlEvents(abort_before=1, abort_window=True, payload_errors=(failed,))
    res = dl.run_job(0, desc, payload, events)
    rec = _record(res)
    assert (rec["status"], rec["blocks"], rec["abort_seen"]) == (seg.ST_ABORTED, 1, 1)
    assert res.coded == dl.pack_bits(res.block_bits[0])


def test_queued_abort_reads_nothing():
    rng = np.random.default_rng(46)
    desc = _descriptor(20496, 0, qm=2, g=30000)
    payload = _payload(rng, desc)
    events = dl.DlEvents(abort_before=0, abort_queued=True, payload_errors=(0,))
    res = dl.run_job(4, desc, payload, events)
    rec = _record(res)
    assert (rec["status"], rec["blocks"], rec["abort_seen"]) == (seg.ST_ABORTED, 0, 1)
    assert res.outcomes == [(0, seg.ST_ABORTED)]
    assert not res.payload_read and res.coded == b""


def _job_lines(out):
    with open(os.path.join(out, "dl_jobs.txt"), encoding="ascii") as handle:
        return [line.split() for line in handle if not line.startswith("end ")]


def test_abort_generators_list_reads_and_outcomes():
    with tempfile.TemporaryDirectory() as scratch:
        gen_dl.build("dl_abort_queued", 1).write(scratch)
        jobs = {int(f[1]): f for f in _job_lines(scratch) if f[0] == "job"}
        assert jobs[1][3] == "20" and jobs[1][11] == "0" and jobs[1][10] == "0"
        assert all(int(jobs[j][11]) == int(jobs[j][5]) > 0 for j in (0, 2, 3))
        with open(os.path.join(scratch, "dl_aborts.txt"), encoding="ascii") as handle:
            assert handle.read().split() == ["dl_abort_queued", "0901", "0900", "16"]

    cases = {
        "dl_abort_payload_err": [(1, seg.ST_ABORTED), (2, dl.ST_PAYLOAD_ERR), (2, seg.ST_ABORTED)],
        "dl_abort_payload_err_drop": [(0, seg.ST_ABORTED), (1, seg.ST_ABORTED)],
        "dl_abort_payload_err_same_block": [(1, dl.ST_PAYLOAD_ERR), (1, seg.ST_ABORTED)],
    }
    base = gen_dl.DL_CMPL_BASE
    for name, expected in cases.items():
        with tempfile.TemporaryDirectory() as scratch:
            gen_dl.build(name, 1).write(scratch)
            lines = _job_lines(scratch)
            allowed = [(int(f[2]), int(f[3], 16)) for f in lines if f[0] == "outcome"]
            assert allowed == expected, name
            with open(os.path.join(scratch, "expect_mask.txt"), encoding="ascii") as handle:
                masked = {int(line.split()[0], 16) for line in handle}
            statuses = {status for _, status in expected}
            assert masked == ({base + 2, base + 4} if len(statuses) > 1 else {base + 4}), name
