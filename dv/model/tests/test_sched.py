import dataclasses
import os
import struct
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from wz_model import gen_sched, gen_top, harq, sched, seg, top  # noqa: E402
from wz_model.sched import PAGE  # noqa: E402

DESC_BASE = 0x1000_0000
CMPL_BASE = 0x1100_0000
RING_STRIDE = 0x1_0000


def tag_of(cell, number):
    return cell << 14 | number


def small(tag, deadline=None, **changes):
    """A one-block BG2 job, valid unless changed."""
    desc = sched.Descriptor(
        tag=tag, tbs=1000, crc_type=seg.CRC_16, bg2=1, zc=104, qm=2, layers=1, g=4000, max_iter=8,
        harq_base=0x4000_0000 + 0x10_0000 * (tag & 0xFF), out_addr=0x2000_0000 + 0x1000 * (tag & 0xFF),
        rpt_addr=0x3000_0000 + 0x100 * (tag & 0xFF), cookie=0x8000_0000_0000_0000 | tag,
    )
    if deadline is not None:
        desc.deadline_valid, desc.deadline = 1, deadline & sched.TIME_MASK
    for key, value in changes.items():
        setattr(desc, key, value)
    return desc


def dummy_stream(tag, beats=10):
    stream = [top.Beat(tag, 0, bytes(16)) for _ in range(beats)]
    stream[-1].tlast = 1
    return stream


def block(mode=1, depth=2, time=0):
    model = sched.Scheduler(staging_depth=depth)
    for cell in range(sched.MAX_CELLS):
        model.write(PAGE * cell + sched.DESC_BASE_LO, DESC_BASE + RING_STRIDE * cell)
        model.write(PAGE * cell + sched.CMPL_BASE_LO, CMPL_BASE + RING_STRIDE * cell)
        model.write(PAGE * cell + sched.RING_LOG2, 4)
    model.write(sched.MODE, mode)
    model.write(sched.TIME, time)
    return model


def post(model, cell, *descs, streams=True):
    """Place descriptors in the ring and ring the doorbell."""
    index = model.desc_tail[cell]
    for desc in descs:
        model.descriptors[cell][index % 16] = desc
        if streams:
            model.streams[desc.tag] = dummy_stream(desc.tag)
        index += 1
    model.write(PAGE * cell + sched.DESC_TAIL, index)


def enable(model, *cells):
    for cell in cells:
        model.write(PAGE * cell + sched.CTRL, 1)


def status_of(model, cell, index):
    for job in model.completions:
        if (job.cell, job.index) == (cell, index):
            return model.status_of(job), bool(job.late_flag)
    raise KeyError((cell, index))


def held_first(model, tag):
    """Cell 0 job that takes the first request and holds its stream, so the others stage."""
    model.hold(tag, 0)
    post(model, 0, small(tag, 10_000))
    enable(model, 0)


# TIME ARITHMETIC


def test_signed_lateness_across_wrap():
    assert sched.is_late(0x0000_0005, 0xFFFF_FFF0)
    assert not sched.is_late(0xFFFF_FFF0, 0x0000_0005)
    assert sched.is_late(0x1234, 0x1234)
    assert not sched.is_late(0x1233, 0x1234)
    assert sched.signed(0x8000_0000) == -(1 << 31)


def test_descriptor_deadline_fields():
    raw = small(0x4001, 0xDEAD_BEEF, harq_id=0x77).pack()
    word6, word7 = struct.unpack_from("<2I", raw, 0x18)
    assert word6 == 0x8000_0077 and word7 == 0xDEAD_BEEF
    assert small(0x4001).pack()[0x18:0x20] == bytes(8)


# ORDER RULE


def test_earliest_deadline_first_over_cells():
    model = block(time=100)
    held_first(model, tag_of(0, 1))
    post(model, 0, small(tag_of(0, 2), 150))
    post(model, 1, small(tag_of(1, 1), 500))
    post(model, 2, small(tag_of(2, 1), 300))
    post(model, 3, small(tag_of(3, 1), 800))
    enable(model, 1, 2, 3)
    assert model.order() == [(0, 0x0001)]
    model.release(tag_of(0, 1))
    assert model.order() == [(0, 0x0001), (0, 0x0002), (2, 0x8001), (1, 0x4001), (3, 0xC001)]


def test_order_by_signed_difference_across_wrap():
    model = block(time=0xFFFF_FF00)
    held_first(model, tag_of(0, 1))
    post(model, 1, small(tag_of(1, 1), 0xFFFF_FFF0))
    post(model, 2, small(tag_of(2, 1), 0x0000_0010))
    post(model, 3, small(tag_of(3, 1), 0xFFFF_FF80))
    enable(model, 1, 2, 3)
    model.release(tag_of(0, 1))
    assert [cell for cell, _ in model.order()] == [0, 3, 1, 2]


def test_ties_broken_round_robin():
    model = block()
    held_first(model, tag_of(0, 1))
    for cell in (1, 2, 3):
        post(model, cell, small(tag_of(cell, 1), 700), small(tag_of(cell, 2), 900))
    post(model, 0, small(tag_of(0, 2), 900))
    enable(model, 1, 2, 3)
    model.release(tag_of(0, 1))
    # cell 0 moved last, so the first tie starts at cell 1, and the 900 tie after cell 3 at cell 0
    assert [cell for cell, _ in model.order()] == [0, 1, 2, 3, 0, 1, 2, 3]


def test_ring_order_within_a_cell():
    model = block()
    held_first(model, tag_of(0, 1))
    post(model, 1, small(tag_of(1, 1), 900), small(tag_of(1, 2), 100))
    post(model, 2, small(tag_of(2, 1), 500))
    enable(model, 1, 2)
    model.release(tag_of(0, 1))
    assert model.order() == [(0, 0x0001), (2, 0x8001), (1, 0x4001), (1, 0x4002)]


def test_key_without_deadline_is_staging_time_plus_slack():
    model = block(time=1000)
    model.write(PAGE * 1 + sched.SLACK, 300)
    held_first(model, tag_of(0, 1))
    post(model, 1, small(tag_of(1, 1)))
    post(model, 2, small(tag_of(2, 1), 1200))
    post(model, 3, small(tag_of(3, 1), 1400))
    enable(model, 1, 2, 3)
    assert model.find(tag_of(1, 1)).key == 1300
    model.release(tag_of(0, 1))
    assert [cell for cell, _ in model.order()] == [0, 2, 1, 3]


def test_slack_reset_value_and_width():
    model = block()
    assert model.read(PAGE * 2 + sched.SLACK) == 192000
    model.write(PAGE * 2 + sched.SLACK, 0xFFFF_FFFF)
    assert model.read(PAGE * 2 + sched.SLACK) == (1 << 30) - 1
    model.write(PAGE * 1 + sched.MODE, 0)
    assert model.read(PAGE * 1 + sched.MODE) == 0 and model.mode == 1


def test_one_request_waits_for_its_stream():
    model = block()
    model.hold(tag_of(1, 1), 0)
    post(model, 1, small(tag_of(1, 1), 400))
    post(model, 2, small(tag_of(2, 1), 200), small(tag_of(2, 2), 300))
    enable(model, 1)
    enable(model, 2)
    # cell 2 staged after cell 1 was requested: nothing moves until that stream begins
    assert model.order() == [(1, 0x4001)]
    assert len(model.table) == 1
    model.release(tag_of(1, 1))
    assert model.order() == [(1, 0x4001), (2, 0x8001), (2, 0x8002)]


def test_staging_depth_does_not_change_the_order():
    orders = []
    for depth in (1, 2):
        model = block(depth=depth)
        held_first(model, tag_of(0, 1))
        post(model, 1, small(tag_of(1, 1), 600), small(tag_of(1, 2), 610))
        post(model, 3, small(tag_of(3, 1), 605), small(tag_of(3, 2), 900))
        enable(model, 1, 3)
        model.release(tag_of(0, 1))
        orders.append(model.order())
    assert orders[0] == orders[1] == [(0, 1), (1, 0x4001), (3, 0xC001), (1, 0x4002), (3, 0xC002)]


# HEADS WITHOUT A STREAM


def test_heads_without_stream_move_while_a_request_waits():
    model = block(time=50)
    model.hold(tag_of(0, 1), 0)
    post(model, 0, small(tag_of(0, 1), 5000))
    enable(model, 0)
    model.desc_faults.add((1, 0))
    post(model, 1, small(tag_of(1, 1)), small(tag_of(1, 2), 600))
    post(model, 2, small(tag_of(2, 1), 700, qm=3))
    post(model, 3, small(tag_of(3, 1), 40))
    enable(model, 1, 2, 3)
    # the descriptor error, the rejected and the late head take slots without a request and
    # wait behind the held job, because completions follow the sequence
    assert model.order() == [(0, 0x0001)]
    moved = {(job.cell, job.index) for job in model.table}
    assert moved == {(0, 0), (1, 0), (2, 0), (3, 0)}
    assert model.find(tag_of(3, 1)).late_at_entry
    model.release(tag_of(0, 1))
    assert model.order() == [(0, 0x0001), (1, 0x4002)]
    assert status_of(model, 1, 0) == (seg.ST_DESC_ERR, False)
    assert status_of(model, 2, 0) == (seg.ST_BAD_QM, False)
    assert status_of(model, 3, 0) == (sched.ST_DEADLINE, False)
    assert model.read(PAGE * 3 + sched.CNT_MISS) == 1
    assert model.read(sched.IRQ_STATUS) & 0xFFE == sched.IRQ_DESC_ERR | sched.IRQ_REJECT | 1 << 11


def test_deadline_free_head_is_never_late():
    model = block(time=0)
    model.write(PAGE * 1 + sched.SLACK, 10)
    held_first(model, tag_of(0, 1))
    post(model, 1, small(tag_of(1, 1)), small(tag_of(1, 2), 100_000))
    enable(model, 1)
    model.write(sched.TIME, 50_000)
    model.release(tag_of(0, 1))
    assert status_of(model, 1, 0) == (seg.ST_OK, False)
    assert status_of(model, 1, 1) == (seg.ST_OK, False)
    assert model.order()[1:] == [(1, 0x4001), (1, 0x4002)]


# VALIDATION


def test_bad_cell():
    model = block()
    post(model, 2, small(tag_of(1, 9), 500), small(tag_of(2, 9), 500))
    enable(model, 2)
    assert status_of(model, 2, 0) == (sched.ST_BAD_CELL, False)
    assert status_of(model, 2, 1) == (seg.ST_OK, False)
    assert model.order() == [(2, 0x8009)]
    assert model.read(sched.IRQ_STATUS) & sched.IRQ_REJECT


def test_deadline_window_of_2_to_the_30():
    model = block(time=0xC000_0000)
    post(model, 1, small(tag_of(1, 1), 0xC000_0000 + (1 << 30)),
         small(tag_of(1, 2), 0xC000_0000 + (1 << 30) + 1),
         small(tag_of(1, 3), 0x4000_0001))
    enable(model, 1)
    assert status_of(model, 1, 0)[0] == seg.ST_OK
    assert status_of(model, 1, 1)[0] == sched.ST_BAD_DEADLINE
    # 0x4000_0001 is 2^31 + 1 after TIME, so it reads as 2^31 - 1 ticks past: late, not out of window
    assert status_of(model, 1, 2) == (sched.ST_DEADLINE, False)


def test_dup_tag_over_staging_precedes_bad_cell():
    model = block()
    held_first(model, tag_of(0, 5))
    post(model, 0, small(tag_of(0, 6), 900))
    post(model, 1, small(tag_of(0, 6), 800), small(tag_of(1, 7), 700, qm=3, crc_type=3))
    enable(model, 1)
    assert model.find(tag_of(0, 6), cell=1).status == seg.ST_DUP_TAG
    assert model.find(tag_of(1, 7)).status == seg.ST_BAD_CRC_TYPE
    model.release(tag_of(0, 5))
    assert model.order() == [(0, 0x0005), (0, 0x0006)]


def test_bad_deadline_and_bad_cell_order():
    model = block(time=0)
    post(model, 3, small(tag_of(2, 1), 0x7000_0000), small(tag_of(3, 1), 0x7000_0000))
    enable(model, 3)
    assert status_of(model, 3, 0)[0] == sched.ST_BAD_CELL
    assert status_of(model, 3, 1)[0] == sched.ST_BAD_DEADLINE


# LATENESS, CANCELS AND ABORTS


def test_late_in_mid_stream_is_cancelled():
    model = block(time=0)
    model.hold(tag_of(1, 1), 3)
    post(model, 1, small(tag_of(1, 1), 400))
    post(model, 2, small(tag_of(2, 1), 900))
    enable(model, 1, 2)
    job = model.find(tag_of(1, 1))
    assert job.beats_taken == 3 and model.order() == [(1, 0x4001), (2, 0x8001)]
    model.write(sched.TIME, 400)
    assert model.requests == [(1, 0x4001, 0), (2, 0x8001, 0), (1, 0x4001, 1)]
    assert job.cut == 3 and status_of(model, 1, 0) == (sched.ST_DEADLINE, False)
    assert status_of(model, 2, 0) == (seg.ST_OK, False)
    assert model.read(PAGE * 1 + sched.CNT_MISS) == 1 and model.read(PAGE * 2 + sched.CNT_MISS) == 0
    assert model.read(sched.IRQ_STATUS) & 0xF00 == 1 << 9


def test_cancel_before_the_stream_begins_opens_the_gate():
    model = block(time=0)
    model.hold(tag_of(1, 1), 0)
    post(model, 1, small(tag_of(1, 1), 400))
    enable(model, 1)
    post(model, 2, small(tag_of(2, 1), 300))
    enable(model, 2)
    assert model.order() == [(1, 0x4001)]
    model.write(sched.TIME, 0x1_0000)
    assert model.requests == [(1, 0x4001, 0), (1, 0x4001, 1)]
    # cell 2's job is late too by now and moves without a request
    assert status_of(model, 2, 0) == (sched.ST_DEADLINE, False)
    assert model.find(tag_of(1, 1)).cut == 0


def test_software_abort_of_a_staged_job():
    model = block(time=0)
    held_first(model, tag_of(0, 1))
    post(model, 0, small(tag_of(0, 2), 500))
    model.write(sched.ABORT, 1 << 31 | tag_of(0, 2))
    assert model.read(sched.ABORT_STATUS) == 1
    model.write(sched.ABORT, 1 << 31 | 0x0777)
    assert model.read(sched.ABORT_STATUS) == 2
    model.release(tag_of(0, 1))
    assert model.order() == [(0, 0x0001)]
    assert status_of(model, 0, 1) == (seg.ST_ABORTED, False)


def test_abort_wins_a_tie_with_the_deadline():
    model = block(time=0)
    model.hold(tag_of(1, 1), 0)
    post(model, 1, small(tag_of(1, 1), 600))
    enable(model, 1)
    model.abort_with_time(tag_of(1, 1), 600)
    assert model.requests == [(1, 0x4001, 0), (1, 0x4001, 1)]
    # the abort decides the status, and the record still carries LATE because TIME had reached
    # the deadline and the status is not DEADLINE
    assert status_of(model, 1, 0) == (seg.ST_ABORTED, True)
    assert model.read(PAGE * 1 + sched.CNT_MISS) == 1


def test_time_written_backward_clears_nothing():
    model = block(time=100)
    model.hold(tag_of(1, 1), 0)
    post(model, 1, small(tag_of(1, 1), 500), small(tag_of(1, 2), 800))
    enable(model, 1)
    model.write(sched.TIME, 600)
    model.write(sched.TIME, 100)
    assert status_of(model, 1, 0) == (sched.ST_DEADLINE, False)
    assert status_of(model, 1, 1) == (seg.ST_OK, False)
    assert model.order() == [(1, 0x4001), (1, 0x4002)]


def test_late_flag_while_the_completion_waits():
    model = block(time=0)
    model.cmpl_faults.add((1, 0))
    model.hold(tag_of(1, 1), 0)
    post(model, 1, small(tag_of(1, 1), 5000))
    post(model, 2, small(tag_of(2, 1), 300))
    enable(model, 1, 2)
    model.release(tag_of(1, 1))
    assert model.halted and model.read(sched.FATAL_CELL) == 1 and model.read(sched.FATAL_INDEX) == 0
    assert model.find(tag_of(2, 1)).phase == "closing"
    post(model, 3, small(tag_of(3, 1), 900))
    enable(model, 3)
    assert model.desc_head[3] == 0
    model.write(sched.TIME, 400)
    model.write(sched.RESTART, 1)
    assert status_of(model, 1, 0) == (seg.ST_OK, False)
    assert status_of(model, 2, 0) == (seg.ST_OK, True)
    assert model.read(PAGE * 2 + sched.CNT_MISS) == 1 and model.read(PAGE * 2 + sched.CNT_CMPL) == 1
    assert model.desc_head[3] == 1
    assert model.find(tag_of(2, 1)).late_after_decode
    assert not model.find(tag_of(1, 1)).late_after_decode


def test_descriptor_error_is_never_late():
    model = block(time=1000)
    model.desc_faults.add((1, 0))
    post(model, 1, small(tag_of(1, 1), 500), small(tag_of(1, 2), 5000))
    enable(model, 1)
    assert status_of(model, 1, 0) == (seg.ST_DESC_ERR, False)
    assert model.read(PAGE * 1 + sched.CNT_MISS) == 0
    expected = sched.evaluate(model, top.Memory())
    record = expected[0].records[0]
    assert struct.unpack_from("<H", record[1], 4)[0] == 0 and record[2] == bytes([0xFF] * 32)


# MODE, IDLE AND INTERRUPTS


def test_mode_change_only_while_idle():
    model = block(mode=0)
    assert model.read(sched.MODE) == 0x100
    post(model, 0, small(tag_of(0, 1)))
    model.hold(tag_of(0, 1), 0)
    enable(model, 0)
    model.write(sched.MODE, 1)
    assert model.read(sched.MODE) == 0 and model.read(sched.IRQ_STATUS) & sched.IRQ_MODE_ERR
    model.write(sched.IRQ_STATUS, sched.IRQ_MODE_ERR)
    model.release(tag_of(0, 1))
    model.write(sched.CTRL, 0)
    model.write(sched.MODE, 1)
    assert model.read(sched.MODE) == 0x101 and not model.read(sched.IRQ_STATUS) & sched.IRQ_MODE_ERR


def test_in_order_mode_serves_cell_zero_and_ignores_deadlines():
    model = block(mode=0, time=1000)
    post(model, 0, small(tag_of(0, 1), 10), small(tag_of(2, 2), 10))
    post(model, 1, small(tag_of(1, 1), 2000))
    enable(model, 0, 1)
    assert model.requests == []
    assert status_of(model, 0, 0) == (seg.ST_OK, False)
    assert status_of(model, 0, 1) == (seg.ST_OK, False)
    assert model.desc_head[1] == 0 and model.read(PAGE * 1 + sched.STATUS) == 0b101


def test_completion_levels_and_irq():
    model = block()
    model.auto_consume = False
    post(model, 2, small(tag_of(2, 1), 500))
    enable(model, 2)
    assert model.read(sched.IRQ_STATUS) == 1 << 14
    assert not model.irq()
    model.write(PAGE * 2 + sched.CTRL, 3)
    assert model.irq()
    model.write(PAGE * 2 + sched.CMPL_TAIL, 1)
    assert not model.irq() and model.read(PAGE * 2 + sched.STATUS) == 0b101


# DATA


def stimulus(run, cell, number, deadline=None, process=None, **shape):
    """A real job from the top-level stimulus, as a deadline descriptor with its beats."""
    tag = tag_of(cell, number)
    desc, bits, _ = run.add_job(tag=tag, process=process, **shape)
    fields = {f.name: getattr(desc, f.name) for f in dataclasses.fields(seg.Descriptor)}
    out = sched.Descriptor(**fields)
    if deadline is not None:
        out.deadline_valid, out.deadline = 1, deadline
    return out, run.streams[-1], bits


def alone(desc, beats, memory=None):
    """The same job decoded by the top-level model alone."""
    cfg = top.Config()
    mem = top.Memory()
    if memory:
        mem.data.update(memory)
    results, _ = top.run(cfg, [desc], beats, mem)
    return results[0]


def test_dr23_requested_jobs_around_jobs_without_stream():
    run = gen_top.TopRun(7)
    model = block(time=1000)
    model.write(sched.TIMEOUT, 0)
    first, first_beats, _ = stimulus(run, 1, 1, 9000, tbs=2000, bg2=1, rate=0.5)
    late, late_beats, _ = stimulus(run, 1, 2, 900, tbs=1000, bg2=1, rate=0.5)
    bad = small(tag_of(1, 3), 5000, qm=3)
    last, last_beats, _ = stimulus(run, 1, 5, 9500, tbs=3000, bg2=1, rate=0.5)
    for desc, beats in ((first, first_beats), (late, late_beats), (last, last_beats)):
        model.streams[desc.tag] = beats
    model.desc_faults.add((1, 3))
    model.hold(first.tag, 0)
    post(model, 1, first, late, bad, small(tag_of(1, 4)), last, streams=False)
    enable(model, 1)
    model.release(first.tag)
    assert model.order() == [(1, 0x4001), (1, 0x4005)]
    memory = top.Memory()
    expected = sched.evaluate(model, memory)
    assert [e.status for e in expected] == [seg.ST_OK, sched.ST_DEADLINE, seg.ST_BAD_QM, seg.ST_DESC_ERR, seg.ST_OK]
    for exp, desc, beats in ((expected[0], first, first_beats), (expected[4], last, last_beats)):
        reference = alone(desc, beats)
        assert reference.status == seg.ST_OK
        assert memory.read(desc.out_addr, len(reference.hard_bytes)) == reference.hard_bytes
        assert struct.unpack_from("<H", exp.records[0][1], 4)[0] == reference.flags
    marker = memory.read(late.rpt_addr, 16)
    assert marker[1] == top.BF_ABORTED | top.BF_NOT_DECODED
    assert expected[1].records[0][2][5] == 0xFF
    assert struct.unpack_from("<H", expected[1].records[0][1], 4)[0] & top.JF_ABORT_SEEN


def test_dr24_late_flush_then_combine_finds_no_prior():
    run = gen_top.TopRun(3)
    model = block(time=1000)
    shape = dict(tbs=3000, bg2=1, rate=0.6, process=0)
    flush, _, bits = stimulus(run, 2, 1, 500, **shape)
    memory = top.Memory()
    prior_run = gen_top.TopRun(11)
    prior_run.preload_prior(flush, bits)
    memory.data.update(prior_run.preload.data)
    base = harq.image_base(flush.harq_base, 0)
    assert harq.unpack_header(memory.read(base, harq.HEADER_BYTES))["valid"] == 1
    retx_desc, retx_llrs = run.reprocess(flush, bits, rv=2, combine=1)
    retx = sched.Descriptor(**{f.name: getattr(retx_desc, f.name) for f in dataclasses.fields(seg.Descriptor)})
    retx.tag, retx.deadline_valid, retx.deadline = tag_of(2, 2), 1, 9000
    model.streams[retx.tag] = run.beats(retx.tag, retx_llrs)
    post(model, 2, flush, retx, streams=False)
    enable(model, 2)
    assert model.order() == [(2, 0x8002)]
    expected = sched.evaluate(model, memory)
    assert expected[0].status == sched.ST_DEADLINE
    header = harq.unpack_header(memory.read(base, harq.HEADER_BYTES))
    assert header["valid"] == 1 and header["bitmap"]
    reference = alone(retx, model.streams[retx.tag])
    assert reference.flags & top.JF_PRIOR_ABSENT and expected[1].flags & top.JF_PRIOR_ABSENT
    assert memory.read(retx.out_addr, len(reference.hard_bytes)) == reference.hard_bytes
    assert expected[1].status == reference.status


def test_preempted_blocks_have_two_forms():
    run = gen_top.TopRun(5)
    model = block(time=0)
    desc, beats, _ = stimulus(run, 1, 1, 800, tbs=10008, bg2=0, rate=0.7, ebn0=5.0)
    model.streams[desc.tag] = beats
    post(model, 1, desc, streams=False)
    model.hold_decode(desc.tag)
    enable(model, 1)
    model.write(sched.TIME, 800)
    model.release_decode(desc.tag)
    job = model.find(desc.tag)
    assert job.outcome == "either" and job.cut is None
    expected = sched.evaluate(model, top.Memory())[0]
    assert expected.cls == "preempt" and [form for form, _, _ in expected.records] == ["some", "all"]
    reference = alone(desc, beats)
    assert len(expected.blocks) == 2
    for r, forms in enumerate(expected.blocks):
        assert forms.decoded["bytes"] == reference.reports[r]["bytes"]
        assert forms.aborted["bytes"][1] & top.BF_ABORTED
    all_record = expected.records[1][1]
    assert all_record[2] == reference.status and struct.unpack_from("<I", all_record, 4)[0] & sched.JF_LATE
    assert expected.records[0][1][2] == sched.ST_DEADLINE


def test_cut_in_mid_stream_leaves_one_form_for_cut_blocks():
    run = gen_top.TopRun(9)
    model = block(time=0)
    desc, beats, _ = stimulus(run, 3, 1, 800, tbs=10008, bg2=0, rate=0.7)
    model.streams[desc.tag] = beats
    first_block = -(-seg.validate(desc)[1].e[0] // 16)
    model.hold(desc.tag, first_block + 3)
    post(model, 3, desc, streams=False)
    enable(model, 3)
    model.write(sched.TIME, 900)
    expected = sched.evaluate(model, top.Memory())[0]
    assert expected.blocks[0].decoded is not None and expected.blocks[1].decoded is None
    assert expected.blocks[1].aborted["bytes"][1] & top.BF_TRUNCATED
    assert [form for form, _, _ in expected.records] == ["some"]
    assert np.any(np.frombuffer(expected.blocks[0].hard, dtype=np.uint8))


def test_moves_without_stream_leave_the_tie_pointer():
    model = block()
    held_first(model, tag_of(0, 1))
    post(model, 3, small(tag_of(3, 1), 500, qm=3))
    post(model, 0, small(tag_of(0, 2), 500))
    post(model, 1, small(tag_of(1, 1), 500))
    enable(model, 1, 3)
    assert model.find(tag_of(3, 1)).seq == 1
    model.release(tag_of(0, 1))
    # cell 0 moved last by the compare, so cell 1 wins the tie although cell 3 moved since
    assert model.order() == [(0, 0x0001), (1, 0x4001), (0, 0x0002)]


# GENERATOR


def generated(name, seed=1):
    run = gen_sched.build(name, seed)
    directory = tempfile.mkdtemp()
    expectations = run.write(directory)
    files = {}
    for entry in os.listdir(directory):
        with open(os.path.join(directory, entry), encoding="ascii") as handle:
            files[entry] = handle.read().splitlines()
    return run, expectations, files


def test_generator_order_has_competing_heads():
    run, expectations, files = generated("sched_order")
    requests = [line.split() for line in files["requests.txt"]]
    assert len(requests) == 17 and all(cancel == "0" for _, _, cancel in requests)
    deadlines = {job.tag: job.desc.deadline for job in run.model.jobs}
    # after the held first job, each request names the earliest of the four heads
    staged = {cell: [j for j in run.model.jobs if j.cell == cell] for cell in range(4)}
    position = {cell: 0 for cell in range(4)}
    position[0] = 1
    competing = 0
    for cell, tag, _ in requests[1:]:
        heads = [staged[c][position[c]] for c in range(4) if position[c] < len(staged[c])]
        earliest = min(sched.signed(deadlines[job.tag] - gen_sched.TIME_START) for job in heads)
        competing += len(heads) == 4
        assert sched.signed(deadlines[int(tag, 16)] - gen_sched.TIME_START) == earliest
        position[int(cell)] += 1
    assert competing >= 6
    assert {exp.cls for exp in expectations} == {"exact"}


def test_generator_no_stream_keeps_both_requested_jobs_exact():
    run, expectations, files = generated("sched_no_stream")
    assert files["requests.txt"] == ["1 4001 0", "1 4006 0", "2 8002 0"]
    memory = {}
    for line in files["mem_init.txt"]:
        addr, data = line.split()
        memory[int(addr, 16)] = bytes.fromhex(data)
    expect = dict(line.split() for line in files["expect.txt"] if not line.startswith("#"))
    for tag in (0x4001, 0x4006):
        job = run.model.find(tag)
        reference = alone(job.desc, run.model.streams[tag])
        assert reference.status == seg.ST_OK
        head = reference.hard_bytes[:64].hex()
        assert expect[f"{job.desc.out_addr:x}"] == head


def test_generator_cancel_outcomes():
    run, expectations, files = generated("sched_cancel")
    outcomes = [line.split() for line in files["outcomes.txt"]]
    jobs = [line for line in outcomes if line[0] == "job"]
    assert [line[3] for line in jobs] == ["4001", "8001", "c001"]
    reports = {(line[3], line[4]) for line in outcomes if line[0] == "report" and line[2] == "0"}
    # the job cut in mid-stream may have decoded its first block, the others cannot
    assert ("0", "d") in reports and ("1", "a") in reports and ("1", "d") not in reports
    assert "3 c001 1" in files["requests.txt"] and "1 4001 1" in files["requests.txt"]


def test_generator_abort_tie_allows_both_statuses():
    run, expectations, files = generated("sched_abort_tie")
    records = [line.split() for line in files["outcomes.txt"] if line.startswith("record")]
    statuses = sorted(bytes.fromhex(line[5])[2] for line in records)
    assert statuses == [seg.ST_ABORTED, sched.ST_DEADLINE]
    assert "rd 054 1 ffffffff" in files["commands.txt"]


def test_generator_every_test_builds():
    for name in gen_sched.TESTS:
        if name in ("sched_mixed", "sched_mixed_inorder", "sched_overload"):
            continue
        run = gen_sched.build(name, 2)
        assert run.model.completions, name


def test_staged_job_is_judged_when_it_moves():
    model = block(time=100)
    held_first(model, tag_of(0, 1))
    post(model, 1, small(tag_of(1, 1), 9000), small(tag_of(1, 2), 500))
    enable(model, 1)
    assert [job.tag for job in model.staged[1]] == [0x4001, 0x4002]
    model.write(sched.TIME, 600)
    model.write(sched.TIME, 100)
    model.release(tag_of(0, 1))
    assert model.order() == [(0, 0x0001), (1, 0x4001), (1, 0x4002)]
    assert status_of(model, 1, 1) == (seg.ST_OK, False)
