import os
import pathlib
import sys
import tempfile

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from wz_model import gen_uci, polar, scl, uci, uci_job  # noqa: E402


def _lines(out, name):
    with open(os.path.join(out, name), encoding="ascii") as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def test_files_agree_with_the_job_model():
    run = gen_uci.build("uci_buffer_reuse", 1)
    with tempfile.TemporaryDirectory() as out:
        results = run.write(out)
        jobs = [fields for fields in _lines(out, "uci_jobs.txt") if fields[0] == "job"]
        expect = {int(fields[0], 16): bytes.fromhex(fields[1]) for fields in _lines(out, "uci_expect.txt")}
        config = {fields[0]: fields[1:] for fields in _lines(out, "config.txt")}
    assert len(jobs) == len(results) == int(config["uci_jobs"][0])
    for fields, res, desc in zip(jobs, results, run.descriptors):
        assert int(fields[3], 16) == res.status
        entry = gen_uci.UCI_CMPL_BASE + uci_job.CMPL_BYTES * res.index
        assert expect[entry] == res.record
        if res.payload:
            assert expect[desc.payload_addr] == res.payload[:64]
            assert int(fields[11]) == len(res.payload) == -(-desc.a // 8)
    rejected = sum(res.status in (0x30, 0x31, 0x32, 0x33, 0x1E) for res in results)
    assert rejected == 4 and int(config["uci_counts"][0]) == rejected


def test_seeds_draw_different_content():
    first = gen_uci.build("uci_segments", 1)
    second = gen_uci.build("uci_segments", 2)
    assert [d.a for d in first.descriptors] == [d.a for d in second.descriptors]
    assert first.memories[0] != second.memories[0]


def test_normal_cases_decode():
    for name in ("uci_pc", "uci_segments", "uci_repeat", "uci_puncture", "uci_n32", "uci_e_max"):
        for res in gen_uci.build(name, 1).evaluate():
            assert res.status == uci.ST_OK, (name, res.index, hex(res.status))


def test_directed_cases_reach_their_rule():
    run = gen_uci.build("uci_list_tie", 1)
    for desc, memory in zip(run.descriptors, run.memories):
        code = uci.code_of(desc.a, desc.e_uci)
        llr = polar.Recovery(np.frombuffer(memory, dtype=np.uint8), code).llr
        assert scl.decode(llr, polar.construct(code), code.crc_name).boundary_ties > 0

    results = gen_uci.build("uci_low_snr", 1).evaluate()
    other = [s for res in results for s in res.segments if s.result and gen_uci.best_path_differs(s.result)]
    assert other and any(res.status == uci.ST_UCI_CRC_FAIL for res in results)

    run = gen_uci.build("uci_dtx_thresh", 1)
    results = run.evaluate()
    assert results[0].status == uci.ST_UCI_DTX and results[1].status == uci.ST_OK
    assert results[0].mag_sums[0] == run.dtx_threshold * results[0].code.e_r - 1
    assert results[1].mag_sums[0] == run.dtx_threshold * results[1].code.e_r
    assert results[-1].flags == uci_job.FLAG_DTX[1]

    run = gen_uci.build("uci_rep_saturating", 1)
    code = uci.code_of(19, 8192)
    acc = polar.Recovery(np.frombuffer(run.memories[0], dtype=np.uint8), code).acc
    assert acc.max() > 127 and acc.min() < -127
    assert (np.frombuffer(run.memories[0], dtype=np.uint8) == 0x80).any()


def test_fault_cases_end_as_planned():
    results = gen_uci.build("uci_errors", 1).evaluate()
    statuses = [res.status for res in results]
    assert statuses == [0x34, 0x00, 0x34, 0x21, 0x01, 0x21, 0x34, 0x00]
    assert [res.bits_written for res in results[:3]] == [200, 20, 0] and results[1].halted

    results = gen_uci.build("uci_abort", 1).evaluate()
    assert [res.status for res in results] == [uci.ST_ABORTED, 0, uci.ST_ABORTED, 0, 0] + [uci.ST_ABORTED] * 2
    assert results[0].bits_written == 1706 // 2 and results[2].bits_written == 0
    assert [res.bits_written for res in results[5:]] == [64, 1706]
