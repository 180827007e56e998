import os
import struct
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from wz_model import (  # noqa: E402
    filler_search,
    gen_engine,
    gen_rr,
    gen_top,
    harq,
    ldpc,
    rm,
    scramble,
    seg,
    top,
    uci_mux,
)


def _good(**changes):
    desc = seg.Descriptor(tbs=1000, crc_type=seg.CRC_16, zc=48, qm=2, layers=1, g=4000, max_iter=8)
    for key, value in changes.items():
        setattr(desc, key, value)
    return desc


def test_validation_codes():
    cases = [
        (dict(), seg.ST_OK),
        (dict(crc_type=3), seg.ST_BAD_CRC_TYPE),
        (dict(crc_type=seg.CRC_24A), seg.ST_BAD_CRC_TYPE),
        (dict(tbs=4000, zc=192), seg.ST_BAD_CRC_TYPE),
        (dict(tbs=1004), seg.ST_BAD_TBS),
        (dict(tbs=0), seg.ST_BAD_TBS),
        (dict(tbs=8456, crc_type=seg.CRC_NONE, zc=384), seg.ST_BAD_TBS),
        (dict(tbs=1277992 + 8, crc_type=seg.CRC_24A), seg.ST_BAD_TBS),
        (dict(zc=52), seg.ST_BAD_ZC),
        (dict(tbs=10000, crc_type=seg.CRC_24A, zc=240), seg.ST_BAD_SEG_ALIGN),
        (dict(tbs=600376, crc_type=seg.CRC_24A, bg2=1, zc=384, g=600000), seg.ST_TOO_MANY_CB),
        (dict(qm=3), seg.ST_BAD_QM),
        (dict(layers=0), seg.ST_BAD_LAYERS),
        (dict(layers=5), seg.ST_BAD_LAYERS),
        (dict(g=4001), seg.ST_BAD_G),
        (dict(g=0), seg.ST_BAD_G),
        (dict(g=1 << 24), seg.ST_BAD_G),
        (dict(lbrm=1, nref=1000), seg.ST_BAD_NCB),
        (dict(max_iter=0), seg.ST_BAD_ITER),
        (dict(max_iter=33), seg.ST_BAD_ITER),
        (dict(et_mode=3), seg.ST_BAD_ET),
        (dict(et_mode=seg.ET_CRC, crc_type=seg.CRC_NONE, tbs=1000, zc=48), seg.ST_BAD_ET),
        (dict(offset=16), seg.ST_BAD_OFFSET),
        (dict(harq_base=0x800), seg.ST_BAD_ALIGN),
        (dict(rpt_addr=0x4), seg.ST_BAD_ALIGN),
    ]
    for changes, expected in cases:
        status, _, _ = seg.validate(_good(**changes))
        assert status == expected, (changes, hex(status))
    status, _, _ = seg.validate(_good(tag=7), tags_in_table=(7,))
    assert status == seg.ST_DUP_TAG


def test_validation_order_and_c_field():
    status, _, c_field = seg.validate(_good(qm=3, max_iter=0, offset=20))
    assert status == seg.ST_BAD_QM and c_field == 1
    status, _, c_field = seg.validate(_good(tbs=1004, qm=3))
    assert status == seg.ST_BAD_TBS and c_field == 0
    status, _, c_field = seg.validate(_good(tbs=600376, crc_type=seg.CRC_24A, bg2=1, zc=384, g=600000))
    assert c_field == 158


def test_block_sizes():
    sizes = seg.block_sizes(6 * 1003, 6, 1, 4)
    assert sum(sizes) == 6 * 1003 and sizes == [1500, 1506, 1506, 1506]
    assert seg.block_sizes(48, 4, 3, 1) == [48]


def test_descriptor_layout():
    raw = seg.Descriptor(tag=0xBEEF, crc_type=1, bg2=1, lbrm=1, combine=1, rv=3, qm=8, layers=4,
                         zc=384, max_iter=32, et_mode=2, offset=15, tbs=1, g=2, nref=3, c_init=4,
                         harq_id=5, harq_base=0x1000, out_addr=0x20, rpt_addr=0x30, cookie=0x99).pack()
    words = struct.unpack("<16I", raw)
    assert words[0] == 0xBEEF | 1 << 16 | 1 << 18 | 1 << 19 | 1 << 20 | 3 << 21 | 8 << 24 | 4 << 28
    assert words[1] == 384 | 32 << 16 | 2 << 22 | 15 << 24
    assert words[2:7] == (1, 2, 3, 4, 5) and words[8] == 0x1000 and words[14] == 0x99
    raw = seg.Descriptor(tag=0x12, qm=2, layers=1, descr_off=1).pack()
    assert struct.unpack("<I", raw[:4])[0] == 0x12 | 2 << 24 | 1 << 28 | 1 << 31
    assert seg.validate(_good(descr_off=1))[0] == seg.ST_OK


def test_conditioning_with_and_without_descrambling():
    raw = np.array([-128, -127, -1, 0, 1, 127, -128, 50])
    received = np.array([1, 1, 1, 1, 1, 1, 0, 1], dtype=bool)
    clamped = [-127, -127, -1, 0, 1, 127, 0, 50]
    assert scramble.condition(raw, 0x5A5A5, received, False).tolist() == clamped
    seq = scramble.gold(0x5A5A5, len(raw))
    signs = np.where(seq == 1, -1, 1)
    assert scramble.condition(raw, 0x5A5A5, received).tolist() == (signs * clamped).tolist()


def test_harq_ack_placement():
    # 17 REs: all 12 of symbol 3, then 5 of symbol 4 at the step floor(12 / 5) = 2
    layout = uci_mux.Layout(subcarriers=12, qm=2, layers=1)
    grid = uci_mux.re_map(layout, 34)
    assert np.flatnonzero(grid[3] == uci_mux.RE_ACK).tolist() == list(range(12))
    assert np.flatnonzero(grid[4] == uci_mux.RE_ACK).tolist() == [0, 2, 4, 6, 8]
    assert (grid == uci_mux.RE_ACK).sum() == 17 and (grid[[2, 11]] == uci_mux.RE_NONE).all()
    data_pos, ack_pos = uci_mux.positions(layout, 34)
    assert ack_pos.tolist() == list(range(48, 72)) + [72, 73, 76, 77, 80, 81, 84, 85, 88, 89]
    assert sorted(data_pos.tolist() + ack_pos.tolist()) == list(range(layout.capacity))

    # a DMRS symbol inside the HARQ-ACK symbols is skipped
    grid = uci_mux.re_map(uci_mux.Layout(dmrs=(2, 4), subcarriers=12), 30)
    assert (grid[4] == uci_mux.RE_NONE).all()
    assert np.flatnonzero(grid[5] == uci_mux.RE_ACK).tolist() == [0, 4, 8]


def test_demultiplexer_descrambles_whole_codeword():
    rng = np.random.default_rng(7)
    layout = uci_mux.Layout(subcarriers=24, qm=4, layers=2)
    c_init = 0x2345_6789
    ack = rng.integers(0, 2, 30 * layout.bits_per_re).astype(np.uint8)
    data = rng.integers(0, 2, layout.capacity - len(ack)).astype(np.uint8)
    codeword = uci_mux.multiplex(data, ack, layout)
    sent = codeword ^ scramble.gold(c_init, len(codeword))
    llrs = np.where(sent == 1, -128, 100)

    data_llrs, ack_llrs = uci_mux.demultiplex(llrs, layout, len(ack), c_init)
    assert np.array_equal(data_llrs < 0, data == 1) and np.array_equal(ack_llrs < 0, ack == 1)
    assert np.abs(data_llrs).max() == 127 and np.abs(ack_llrs).max() == 127

    # Split without descrambling and descrambled from c_init contiguously, as the
    # block does with DESCR_OFF 0: right up to the first HARQ-ACK RE, then about
    # half the signs are wrong.
    raw, _ = uci_mux.split(llrs, layout, len(ack))
    block = scramble.condition(raw, c_init, np.ones(len(raw), dtype=bool))
    first = uci_mux.positions(layout, len(ack))[1][0]
    wrong = (block < 0) != (data == 1)
    assert not wrong[:first].any()
    assert 0.35 < wrong[first:].mean() < 0.65


def test_rate_recovery_adds_in_stream_order():
    # BG2 Zc 2, K' 8: filler is buffer positions 4 to 15, 88 positions remain,
    # so LLR 88 lands on the position of LLR 0.
    llrs = np.zeros(89, dtype=np.int32)
    llrs[0], llrs[88] = 100, -100
    prior = np.zeros(100, dtype=np.int32)
    prior[0] = 100
    soft, touched = rm.recover(llrs, prior, 1, 0, 100, 4, 16, 2)
    assert soft[0] == 27
    soft, _ = rm.recover(-llrs, -prior, 1, 0, 100, 4, 16, 2)
    assert soft[0] == -27
    assert touched == (1 << 50) - 1 - sum(1 << j for j in range(2, 8))


def test_rate_recovery_skips_filler_and_wraps():
    pos = rm.buffer_positions(10, 96, 100, 4, 16)
    assert pos.tolist() == [96, 97, 98, 99, 0, 1, 2, 3, 16, 17]
    assert rm.stream_to_element(8, 4).tolist() == [0, 2, 4, 6, 1, 3, 5, 7]


def test_decoder_no_data_and_all_zero_rules():
    zc, k, n = 8, 176, 528
    res = ldpc.decode(np.zeros(n), (1 << 66) - 1, 0, zc, 150, k, n, 5, seg.ET_CRC, 1, seg.CRC_SEL_16)
    assert (res.no_data, res.syn_ok, res.crc_ok, res.iterations) == (1, 0, 0, 5)
    soft = np.full(n, 20)
    res = ldpc.decode(soft, (1 << 66) - 1, 0, zc, 150, k, n, 5, seg.ET_SYNDROME, 1, seg.CRC_SEL_16)
    assert (res.no_data, res.syn_ok, res.crc_ok, res.iterations) == (0, 1, 1, 1)
    assert not res.hard.any()

    # all-zero systematic bits pass the CRC but count only with convergence
    soft = np.full(n, 100)
    soft[30 * zc : 30 * zc + 3] = -127
    res = ldpc.decode(soft, (1 << 66) - 1, 0, zc, 150, k, n, 1, seg.ET_OFF, 1, seg.CRC_SEL_16)
    assert not res.hard.any() and (res.syn_ok, res.crc_ok) == (0, 0)


def test_harq_layouts():
    raw = harq.pack_header(0x1234, 1, 1, 384, 25344, 8448, 7, (1 << 65) | 5)
    head = harq.unpack_header(raw)
    assert head["crc_ok"] and head["valid"] and head["bitmap"] == (1 << 65) | 5
    assert (head["zc"], head["ncb"], head["kp"], head["r"], head["harq_id"]) == (384, 25344, 8448, 7, 0x1234)
    line = harq.pack_line(np.arange(-20, 20), 40, 0x1234, 7, 65)
    assert len(line) == 3 * 32
    assert harq.unpack_line(line, 40, 0x1234, 7, 65).tolist() == list(range(-20, 20))
    assert harq.unpack_line(line, 40, 0x1234, 7, 64) is None
    assert line[64 + 4 : 64 + 8] == bytes([0x34, 0x12, 7, 65])


def _beats(run, tag, count, tlast=True):
    return run.beats(tag, np.full(16 * count, 5), tlast)


def test_policing_rules():
    run = gen_top.TopRun(1)
    jobs = [(1, "accepted", 64), (2, "rejected", 0), (3, "accepted", 40), (4, "silent", 0), (5, "accepted", 32)]
    beats = _beats(run, 1, 2, tlast=True)  # early TLAST
    beats += _beats(run, 9, 1)  # stray
    beats += _beats(run, 1, 1)  # late beat of a closed job
    beats += _beats(run, 3, 3, tlast=False)  # closes the rejected job 2, then job 3 takes 40 LLRs
    beats += _beats(run, 3, 2)  # overrun, discarded up to TLAST
    beats += _beats(run, 5, 1, tlast=False)  # job 4 takes no beats
    beats += _beats(run, 5, 1)
    states, dropped = top.police(jobs, beats, timeout=0)
    assert states[0].truncated and states[0].count == 32
    assert not states[2].truncated and states[2].overrun and states[2].count == 40
    assert states[4].count == 32 and not states[4].overrun and not states[4].truncated
    assert dropped == {"recent": 1, "stray": 1}


def test_policing_silent_jobs_hold_no_tag():
    run = gen_top.TopRun(1)
    # Job 1 is a DUP_TAG job with job 0's tag, job 2 a descriptor error whose tag reads as 0.
    jobs = [(1, "accepted", 32), (1, "silent", 0), (0, "silent", 0), (3, "accepted", 32), (4, "accepted", 32)]
    beats = _beats(run, 1, 2)
    beats += _beats(run, 0, 1)  # no job holds tag 0: stray
    beats += _beats(run, 3, 2)
    states, dropped = top.police(jobs, beats + _beats(run, 4, 2), timeout=0)
    assert states[3].count == 32 and states[4].count == 32
    assert dropped == {"recent": 0, "stray": 1}
    # A beat with a silent job's tag claims nothing from the current job by rule 2.
    jobs = [(7, "accepted", 32), (8, "silent", 0), (9, "accepted", 32)]
    states, dropped = top.police(jobs, _beats(run, 7, 1, tlast=False) + _beats(run, 8, 1) + _beats(run, 7, 1)
                                 + _beats(run, 9, 2), timeout=0)
    assert states[0].count == 32 and not states[0].truncated
    assert dropped == {"recent": 0, "stray": 1}


def test_policing_lost_streams_and_timeout():
    run = gen_top.TopRun(1)
    jobs = [(1, "accepted", 32), (2, "accepted", 32), (3, "accepted", 32)]
    states, _ = top.police(jobs, _beats(run, 2, 2) + _beats(run, 3, 2), timeout=0)
    assert states[0].truncated and states[0].count == 0 and states[1].count == 32
    try:
        top.police(jobs, _beats(run, 1, 2), timeout=0)
    except ValueError:
        pass
    else:
        raise AssertionError("a job that never closes must not pass silently")
    states, _ = top.police(jobs, _beats(run, 1, 2), timeout=100)
    assert states[1].timed_out and states[2].timed_out and not states[0].timed_out


def test_policing_stall_timeout():
    run = gen_top.TopRun(1)
    jobs = [(1, "accepted", 64), (2, "accepted", 32)]
    beats = _beats(run, 1, 4)
    beats[2].timeouts_before = 1
    states, dropped = top.police(jobs, beats + _beats(run, 2, 2), timeout=200)
    assert states[0].timed_out and states[0].truncated and states[0].count == 32
    assert states[1].count == 32 and not states[1].timed_out
    assert dropped == {"recent": 2, "stray": 0}
    try:
        top.police(jobs, beats, timeout=0)
    except ValueError:
        pass
    else:
        raise AssertionError("a stall cannot close a job with TIMEOUT 0")


def test_policing_drops_leave_the_timeout():
    run = gen_top.TopRun(1)
    jobs = [(1, "accepted", 64), (2, "accepted", 32)]
    # 1,000 late beats and 1,000 stray ones while job 1 is current, at TIMEOUT 100
    beats = _beats(run, 1, 1) + _beats(run, 1, 1000) + _beats(run, 9, 1000) + _beats(run, 2, 2)
    states, dropped = top.police(jobs, beats, timeout=100)
    assert states[1].count == 32 and not states[1].timed_out
    assert dropped == {"recent": 1000, "stray": 1000}
    # discards after job 0's G LLRs
    beats = _beats(run, 1, 4, tlast=False) + _beats(run, 1, 1000) + _beats(run, 2, 2)
    states, _ = top.police(jobs, beats, timeout=100)
    assert states[0].overrun and states[1].count == 32 and not states[1].timed_out


def test_policing_tail_guard():
    assert top.TAIL_GUARD == 1 << 20
    run = gen_top.TopRun(1)
    jobs = [(1, "accepted", 64), (2, "accepted", 32), (3, "accepted", 32)]
    saved = top.TAIL_GUARD
    top.TAIL_GUARD = 16
    try:
        # 16 drop cycles close job 1, and its own beats are then late
        beats = _beats(run, 1, 1) + _beats(run, 1, 16) + _beats(run, 2, 2) + _beats(run, 3, 2)
        states, dropped = top.police(jobs, beats, timeout=100)
        assert states[1].timed_out and states[1].count == 0 and states[2].count == 32
        assert dropped == {"recent": 18, "stray": 0}
        # off with TIMEOUT 0
        states, _ = top.police(jobs, beats, timeout=0)
        assert states[1].count == 32 and not states[1].timed_out
        # a beat of the current job restarts it
        beats = _beats(run, 1, 1) + _beats(run, 9, 15) + _beats(run, 2, 1, tlast=False) + _beats(run, 9, 15)
        states, _ = top.police(jobs, beats + _beats(run, 2, 1) + _beats(run, 3, 2), timeout=100)
        assert states[1].count == 32 and not states[1].timed_out
        # overrun discards count as well
        beats = _beats(run, 1, 4, tlast=False) + _beats(run, 1, 16, tlast=False) + _beats(run, 1, 1)
        states, dropped = top.police(jobs, beats + _beats(run, 3, 2), timeout=100)
        assert states[0].overrun and states[1].timed_out and states[2].count == 32
        assert dropped == {"recent": 0, "stray": 0}
    finally:
        top.TAIL_GUARD = saved


def test_tail_tests_close_only_the_first_job():
    for name in ("tail_stall", "tail_overrun", "tail_abort"):
        _, results, dropped, beats = gen_top.build(name, 1).evaluate()
        assert all(res.status == seg.ST_OK and res.flags == top.JF_TB_CRC_OK for res in results[1:]), name
        assert dropped["stray"] == 0
        if name != "tail_overrun":
            assert dropped["recent"] > gen_top.TAIL_TIMEOUT


def test_filler_blocks_tell_the_decisions_apart():
    for case in ("a", "b"):
        tb_bits, specified, sign = filler_search.outcomes(case, *filler_search.BLOCKS[case])
        assert filler_search.fits(case, tb_bits, specified, sign)
        assert specified.filler_min < 0
        assert not specified.hard[len(tb_bits) + 16 :].any()


def test_policing_window_past_rejected_jobs():
    run = gen_top.TopRun(1)
    jobs = [(1, "accepted", 32)] + [(2 + n, "rejected", 0) for n in range(8)]
    jobs += [(10 + n, "accepted", 32) for n in range(9)]
    # Rejected jobs 1 to 8 may have left the table, so job 9 is within reach of job 1's beats.
    states, dropped = top.police(jobs, _beats(run, 1, 2) + _beats(run, 10, 2), timeout=100)
    assert states[9].count == 32 and dropped == {"recent": 0, "stray": 0}
    # Accepted job 9 cannot leave before its stream closes, so job 17, eight past it, is not.
    states, dropped = top.police(jobs, _beats(run, 1, 2) + _beats(run, 18, 1), timeout=100)
    assert states[17].count == 0 and dropped == {"recent": 0, "stray": 1}


def test_top_flush_then_combine():
    run = gen_top.build("combine", 3)
    mem, results, _, _ = run.evaluate()
    flush, retx = results
    assert retx.status == seg.ST_OK and retx.flags & top.JF_TB_CRC_OK
    head = harq.unpack_header(mem.read(run.descriptors[0].harq_base, 32))
    assert head["valid"] and head["crc_ok"] and head["bitmap"] & 1 and (head["bitmap"] >> 40) & 1
    assert flush.reports[0]["flags"] == 0 and not retx.reports[0]["flags"] & top.BF_PRIOR_ABSENT


def test_top_generators_write_files():
    with tempfile.TemporaryDirectory() as out:
        for name in ("smoke", "reject", "dr6_dtx_flush", "slverr_harq", "lost_streams"):
            results = gen_top.build(name, 1).write(os.path.join(out, name))
            for fname in ("config.txt", "mem_init.txt", "stream.txt", "expect.txt", "harq_allowed.txt"):
                assert os.path.getsize(os.path.join(out, name, fname)) > 0
            statuses = [r.status for r in results]
            if name == "smoke":
                assert statuses == [seg.ST_OK]
                with open(os.path.join(out, name, "jobs.txt")) as handle:
                    closing = handle.read().splitlines()[1].split()
                assert closing[:4] == ["0", "-", "-", "00"] and int(closing[5]) > top.FIXED_DRAIN
            if name == "reject":
                assert set(range(0x11, 0x20)) - {0x18} <= set(statuses)
            if name == "dr6_dtx_flush":
                assert results[1].flags & top.JF_DTX and results[2].flags & top.JF_PRIOR_ABSENT
            if name == "slverr_harq":
                assert results[0].flags & top.JF_HARQ_INTEGRITY
            if name == "lost_streams":
                assert all(results[i].flags & top.JF_TRUNCATED for i in (1, 2))
                assert results[3].status == seg.ST_OK


def test_top_aborts():
    run = gen_top.build("abort_mid_block", 1)
    mem, results, dropped, beats = run.evaluate()
    aborted, clean = results
    assert aborted.status == seg.ST_ABORTED
    assert aborted.flags == top.JF_TRUNCATED | top.JF_ABORT_SEEN and aborted.failed_blocks == 3
    done = top.BF_ABORTED | top.BF_NOT_DECODED
    assert [b["flags"] for b in aborted.reports] == [done | top.BF_TRUNCATED, done, done]
    assert not any(aborted.hard_bytes) and aborted.reports[1]["bytes"][4:12] == bytes(8)
    assert dropped["recent"] == len(run.streams[0]) - run.hold and dropped["stray"] == 0

    # The clean job behind the abort is modelled exactly as in a run of its own.
    alone = gen_top.TopRun(1)
    alone.descriptors = run.descriptors[1:]
    alone.streams = run.streams[1:]
    _, alone_results, _, _ = alone.evaluate()
    assert alone_results[0].hard_bytes == clean.hard_bytes
    assert [b["bytes"] for b in alone_results[0].reports] == [b["bytes"] for b in clean.reports]

    run = gen_top.build("abort_mid_decode", 1)
    mem, results, _, _ = run.evaluate()
    assert results[0].masked_iterations and results[0].flags == top.JF_ABORT_SEEN
    assert mem.masks == {run.cfg.cmpl_base + 6: 0xC0, run.descriptors[0].rpt_addr: 0xC0}

    run = gen_top.build("abort_before_stream", 1)
    mem, results, _, _ = run.evaluate()
    assert all(b["flags"] == top.BF_ABORTED | top.BF_NOT_DECODED for b in results[1].reports)
    head = harq.unpack_header(mem.read(run.descriptors[1].harq_base, 32))
    assert not head["valid"] and head["bitmap"] == 0


def test_top_harq_write_errors():
    for name in ("harq_wr_err_line", "harq_wr_err_header"):
        run = gen_top.build(name, 1)
        _, results, _, _ = run.evaluate()
        flush, retx = results
        assert [b["flags"] & top.BF_HARQ_WR_ERR for b in flush.reports] == [0, top.BF_HARQ_WR_ERR, 0]
        assert flush.flags & top.JF_HARQ_WR_ERR
        assert [b["flags"] & top.BF_PRIOR_ABSENT for b in retx.reports] == [0, top.BF_PRIOR_ABSENT, 0]


def test_top_combine_dtx_keeps_image():
    run = gen_top.build("combine_dtx", 1)
    _, results, _, _ = run.evaluate()
    image = harq.image_base(run.descriptors[0].harq_base, 1)
    assert results[0].reports[1]["flags"] == top.BF_DTX | top.BF_NOT_DECODED
    assert not any(image <= a < image + harq.STRIDE for a, _ in results[0].harq_writes)
    assert not results[1].reports[1]["flags"] & top.BF_PRIOR_ABSENT


def _alone(run, jobs):
    """Results of the given jobs in a run of their own on the same preloaded memory."""
    alone = gen_top.TopRun(1)
    alone.preload = run.preload
    alone.descriptors = [run.descriptors[i] for i in jobs]
    alone.streams = [run.streams[i] for i in jobs]
    return alone.evaluate()[1]


def test_top_combine_markers_read_prior():
    marker = top.BF_ABORTED | top.BF_NOT_DECODED
    expected = {
        "combine_abort_marker": [marker] * 3,
        "combine_abort_marker_integrity": [marker | top.BF_HARQ_INTEGRITY] * 3,
        "combine_abort_marker_absent": [marker | top.BF_PRIOR_ABSENT] * 3,
    }
    for name, flags in expected.items():
        run = gen_top.build(name, 1)
        _, results, _, _ = run.evaluate()
        aborted = results[1]
        assert aborted.status == seg.ST_ABORTED and [b["flags"] for b in aborted.reports] == flags
        assert aborted.harq_writes == [] and not any(aborted.hard_bytes)
        assert bool(aborted.flags & top.JF_HARQ_INTEGRITY) == (name == "combine_abort_marker_integrity")
        assert bool(aborted.flags & top.JF_PRIOR_ABSENT) == (name == "combine_abort_marker_absent")

        # Every job after the aborted one equals a run without it, so its markers left the images alone.
        later = list(range(2, len(results)))
        for res, clean in zip((results[i] for i in later), _alone(run, later)):
            assert res.status == clean.status and res.flags == clean.flags
            assert res.hard_bytes == clean.hard_bytes and res.reports == clean.reports
        if name == "combine_abort_marker":
            assert results[2].status == seg.ST_OK and not any(b["flags"] for b in results[2].reports)
        if name == "combine_abort_marker_integrity":
            assert [b["flags"] for b in results[2].reports] == [top.BF_HARQ_INTEGRITY] * 2 + [0]
            assert len(run.faults) == 1 and run.faults[0][0] == "slverr_harq"

    # A read error on a marker's header is an integrity failure and is taken by the marker.
    run = gen_top.build("combine_abort_marker", 1)
    header = harq.image_base(run.descriptors[1].harq_base, 2)
    run.faults.append(("slverr_harq", header))
    _, results, _, _ = run.evaluate()
    assert [b["flags"] & top.BF_HARQ_INTEGRITY for b in results[1].reports] == [0, 0, top.BF_HARQ_INTEGRITY]
    assert not any(b["flags"] for b in results[2].reports)


def test_top_combine_dtx_unusable_prior():
    run = gen_top.build("combine_dtx_unusable", 1)
    _, results, _, _ = run.evaluate()
    dtx = top.BF_DTX | top.BF_NOT_DECODED
    assert [b["flags"] for b in results[0].reports] == [dtx] * 3
    assert [b["flags"] for b in results[1].reports] == [dtx | top.BF_HARQ_INTEGRITY] * 2 + [dtx]
    assert [b["flags"] for b in results[2].reports] == [dtx | top.BF_PRIOR_ABSENT] * 3
    assert results[1].flags & top.JF_HARQ_INTEGRITY and results[2].flags & top.JF_PRIOR_ABSENT
    assert all(res.harq_writes == [] for res in results[:3])
    assert results[3].status == seg.ST_OK


def test_top_same_base_meets():
    offsets = set()
    for seed in range(1, 7):
        run = gen_top.build("dr14_retx_same_cycle", seed)
        _, results, _, _ = run.evaluate()
        for first, second, offset in run.meets:
            offsets.add(offset)
            older, newer, refill = (run.descriptors[i] for i in (first, second, first + 8))
            assert older.harq_base == newer.harq_base and not older.combine and newer.combine
            assert refill.harq_base != older.harq_base
            assert not any(b["flags"] & top.BF_PRIOR_ABSENT for b in results[second].reports)
    assert offsets == set(range(gen_top.MEET_FIRST, gen_top.MEET_FIRST + gen_top.MEET_SPAN))

    run = gen_top.build("dr15_flush_abort_behind_combine", 1)
    mem, results, _, _ = run.evaluate()
    combine, flush, retx = results[:3]
    assert not any(b["flags"] & top.BF_PRIOR_ABSENT for b in combine.reports)
    assert flush.status == seg.ST_ABORTED
    assert all(b["flags"] == top.BF_ABORTED | top.BF_NOT_DECODED for b in flush.reports)
    assert all(b["flags"] & top.BF_PRIOR_ABSENT for b in retx.reports)
    for r in range(len(retx.reports)):
        head = harq.unpack_header(mem.read(harq.image_base(run.descriptors[2].harq_base, r), 32))
        assert head["valid"] and head["harq_id"] == run.descriptors[0].harq_id


def test_top_abort_rejected_and_mid_writeback():
    run = gen_top.build("abort_rejected", 1)
    _, results, dropped, _ = run.evaluate()
    assert results[1].status == seg.ST_BAD_QM and results[1].flags == top.JF_ABORT_SEEN
    assert dropped == {"recent": 7, "stray": 0} and results[2].status == seg.ST_OK
    alone = gen_top.TopRun(1)
    alone.descriptors = run.descriptors[2:]
    alone.streams = run.streams[2:]
    _, alone_results, _, _ = alone.evaluate()
    assert alone_results[0].hard_bytes == results[2].hard_bytes

    run = gen_top.build("abort_mid_writeback", 1)
    mem, results, _, _ = run.evaluate()
    assert results[0].status == seg.ST_ABORTED and results[0].masked_iterations
    head = harq.unpack_header(mem.read(run.descriptors[0].harq_base, 32))
    assert head["valid"] and not results[1].reports[0]["flags"] & top.BF_PRIOR_ABSENT
    run.aborts = []
    _, clean, _, _ = run.evaluate()
    assert clean[1].hard_bytes == results[1].hard_bytes and clean[1].reports == results[1].reports


def test_completion_bound():
    assert top.row_degrees(0)[:5] == [19, 19, 19, 19, 3] and sum(top.row_degrees(0)) == 316
    assert top.rows_cycles(0, (1 << 66) - 1) == 316 + 7 * 46
    assert top.rows_cycles(0, 0) == 4 * (19 + 7)
    desc = _good(et_mode=seg.ET_CRC, max_iter=2)
    _, sg, _ = seg.validate(desc)
    rows = top.rows_cycles(0, 0)
    readout = sg.k // sg.zc + -(-sg.k // 128) + 16
    lines = -(-sg.ncb // sg.zc) * (-(-sg.zc // 32) + 1)
    expected = 2 * (rows + 36 + readout) + 8 + sg.n // sg.zc + 2 + rows + 36 + readout + -(-5 * lines // 2)
    assert top.block_allowance(desc, sg, 0) == expected
    assert top.job_allowance(desc, sg, [{"has_data": 0}]) == expected + desc.g // 16


def test_engine_and_rr_generators():
    with tempfile.TemporaryDirectory() as out:
        summary = gen_engine.write_vectors(5, 40, out)
        assert len(summary["zc"]) >= 8 and summary["passed"] > 10
        with open(os.path.join(out, "engine_sb.txt")) as handle:
            assert sum(1 for _ in handle) == 40 * 67
        with open(os.path.join(out, "engine_exp.txt")) as handle:
            assert sum(1 for _ in handle) == 40 * 23
        gen_rr.write_vectors(5, 16, out)
        with open(os.path.join(out, "rr_exp.txt")) as handle:
            assert sum(1 for _ in handle) == 16 * 67


def test_every_top_test_builds():
    for name in gen_top.TESTS:
        run = gen_top.build(name, 4)
        _, results, _, _ = run.evaluate()
        assert len(results) == len(run.descriptors) <= 1 << run.cfg.ring_log2
