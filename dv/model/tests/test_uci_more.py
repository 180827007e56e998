import os
import pathlib
import sys
import tempfile

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from wz_model import gen_uci, uci, uci_job, uci_more  # noqa: E402


def _config(run):
    with tempfile.TemporaryDirectory() as out:
        results = run.write(out)
        with open(os.path.join(out, "config.txt"), encoding="ascii") as handle:
            lines = [line.split() for line in handle if line.strip()]
    return results, lines


def test_abort_stages_predict_every_segment_written():
    run = gen_uci.build("uci_abort_stages", 1)
    results, lines = _config(run)
    aborts = [fields[1:] for fields in lines if fields[0] == "uci_stage_abort"]
    assert [stage for _, stage, _, _ in aborts] == ["decode", "done", "decode", "payload", "payload", "unknown"]
    for tag, stage, job, beats in aborts:
        res = results[int(job)]
        assert int(beats) == res.llr_beats
        found = uci_more.ABORT_STAGES[stage]
        assert int(tag, 16) == (run.descriptors[int(job)].tag if stage != "unknown" else uci_more.UNKNOWN_TAG)
        assert (res.status == uci.ST_ABORTED) == found
        assert bool(res.flags & uci_job.FLAG_ABORT_SEEN) == found
        assert res.bits_written == res.code.a and len(res.segments) == res.code.c


def test_reset_line():
    run = gen_uci.build("uci_reset", 2)
    _, lines = _config(run)
    assert ["uci_reset_completions", "4"] in lines


def test_pusch_parts_decode():
    run = gen_uci.build("uci_pusch_demux", 3)
    uplink = run.top.evaluate()[1]
    assert len(uplink) == len(run.descriptors) == 3
    for desc, res in zip(run.top.descriptors, run.evaluate()):
        assert desc.descr_off == 1 and res.status == uci.ST_OK
    assert run.evaluate()[1].code.c == 2
