import os
import tempfile

from wz_model import uci, uci_faults

JOBS = (
    "# batch_index uci_index kind variant status allowance_cycles\n"
    "16 0 uci_llr_slverr - 34 5000\n"
    "17 1 uci_abort first_read 20 3000\n"
    "18 2 uci_desc_slverr - 01 0\n"
)


def run_check(log, timing):
    with tempfile.TemporaryDirectory() as directory:
        with open(os.path.join(directory, uci_faults.JOBS_FILE), "w", encoding="ascii") as handle:
            handle.write(JOBS)
        with open(os.path.join(directory, "timing.txt"), "w", encoding="ascii") as handle:
            handle.write("beat 0 10\ncmpl 0 500\n" + "".join(f"uci {line}\n" for line in timing))
        blamed, _, _ = uci_faults.blamed_jobs(log)
        return {index: (ok, reason, latency) for index, _, _, ok, reason, latency, _ in uci_faults.check(directory, None, blamed)}


GOOD_TIMING = ("0 100 3000 3000", "1 130 3900 3900", "2 160 3950 3950")


def test_draw_covers_every_kind():
    seen = {(spec["kind"], spec["variant"]) for seed in range(1000, 1100) for spec in uci_faults.draw(seed, 4)}
    kinds = {kind for kind, _ in seen}
    assert kinds == set(uci_faults.KINDS)
    assert ("uci_abort", "first_read") in seen and ("uci_abort", "filling") in seen
    assert uci_faults.draw(1234, 4) == uci_faults.draw(1234, 4)
    for seed in range(1000, 1020):
        for spec in uci_faults.draw(seed, 4):
            assert uci.validate(spec["a"], spec["e_uci"])[0] == uci.ST_OK
            if spec["variant"] == "filling":
                assert spec["e_uci"] // uci.segments(spec["a"], spec["e_uci"]) >= uci_faults.FILLING_MIN_E_R


def test_clean_batch_passes():
    outcomes = run_check("PASS b000\n", GOOD_TIMING)
    assert all(ok for ok, _, _ in outcomes.values())
    # latency from the later of the descriptor read and the previous OKAY completion
    assert outcomes[17][2] == 3900 - 3000 and outcomes[18][2] == 3950 - 3900


def test_mismatch_is_charged_to_its_job():
    log = "MISMATCH uci job 1 (tag 0x0c01) completion word 2 at 0x15000028 expected 00010012 got 00010000\n"
    log += "ERROR register UCI_CNT_BLOCKS read 0x00000002, expected 0x00000003 under mask 0xffffffff\nFAIL b000\n"
    outcomes = run_check(log, GOOD_TIMING)
    assert [index for index, (ok, _, _) in outcomes.items() if not ok] == [17]


def test_unattributed_uci_error_fails_every_uci_job():
    log = "ERROR register UCI_CNT_DTX read 0x00000001, expected 0x00000000 under mask 0xffffffff\nFAIL b000\n"
    outcomes = run_check(log, GOOD_TIMING)
    assert not any(ok for ok, _, _ in outcomes.values())


def test_late_or_missing_completion_fails():
    late = ("0 100 7000 7000",) + GOOD_TIMING[1:]
    outcomes = run_check("PASS b000\n", late)
    assert not outcomes[16][0] and "bound" in outcomes[16][1]
    outcomes = run_check("PASS b000\n", GOOD_TIMING[:2])
    assert not outcomes[18][0] and outcomes[17][0]
