import numpy as np

from . import seg, tx, uci, uci_job, uci_mux

# Stages at which the testbench writes UCI_ABORT, and whether the abort finds its job
ABORT_STAGES = {
    "decode": True,  # every LLR beat of the job requested, no payload write yet
    "payload": True,  # the first payload burst accepted, write channel held
    "unknown": False,  # a tag no job holds, once the job's first LLR read is issued
    "done": False,  # the job's tag after its completion is written
}
UNKNOWN_TAG = 0x0BAD


def abort_at_stage(run, job, stage):
    """UCI_ABORT timed by the testbench at a stage of job. An abort that finds the job after
    its last segment has started ends nothing early: every segment is decoded and written,
    and the completion reports ABORTED with ABORT_SEEN."""
    desc = run.descriptors[job]
    status, code = uci.validate(desc.a, desc.e_uci, desc.llr_addr, desc.payload_addr)
    assert status == uci.ST_OK
    tag = UNKNOWN_TAG if stage == "unknown" else desc.tag
    assert all(other.tag != UNKNOWN_TAG for other in run.descriptors)
    if ABORT_STAGES[stage]:
        run.event(job).abort_before = code.c
    beats = sum(hi - lo + 1 for lo, hi in (uci_job.segment_beats(code, r) for r in range(code.c)))
    run.extra_config.append(f"uci_stage_abort {tag:04x} {stage} {job} {beats}")


def reset_after(run, completions):
    """Reset of the whole block once this many UCI completions are written, then the same
    jobs again on reprogrammed rings."""
    assert 0 < completions < len(run.descriptors)
    run.extra_config.append(f"uci_reset_completions {completions}")


def pusch_with_uci(run, a, ack_bits, layout, tbs=1600, ebn0=4.0, amplitude=10.0):
    """One PUSCH carrying a UL-SCH transport block and a polar-coded UCI part of ack_bits
    bits, placed as HARQ-ACK by TS 38.212 section 6.2.7, scrambled whole and sent through
    an AWGN channel. The demultiplexer descrambles the whole codeword: the UL-SCH LLRs go
    on the stream with DESCR_OFF 1, the UCI LLRs to memory for a UCI job of E_UCI ack_bits."""
    status, code = uci.validate(a, ack_bits)
    assert status == uci.ST_OK and code.c * code.e_r == ack_bits
    a_bits = run.rng.integers(0, 2, a).astype(np.uint8)
    ack = uci.encode_job(a_bits, code)

    top = run.top
    tb_bits = top.rng.integers(0, 2, tbs).astype(np.uint8)
    g = layout.capacity - ack_bits
    shape = dict(bg2=1, qm=layout.qm, layers=layout.layers, g=g, tb_bits=tb_bits)
    desc, _, _ = top.add_job(tbs, override={"descr_off": 1}, **shape)
    _, sg, _ = seg.validate(desc)

    # transmitter, scrambling over the multiplexed codeword
    codeword = uci_mux.multiplex(top.coded_bits(desc, sg, tb_bits), ack, layout)
    sigma = tx.sigma_for(amplitude, sg.b / g, ebn0)
    llrs = tx.noisy_llrs(tx.scramble_bits(codeword, desc.c_init), amplitude, sigma, top.rng)

    # demultiplexer
    data, ack_llrs = uci_mux.demultiplex(llrs, layout, ack_bits, desc.c_init)
    top.streams[-1] = top.beats(desc.tag, data)
    label = f"A {a} E_UCI {ack_bits} HARQ-ACK of uplink job {len(top.descriptors) - 1}"
    run.add_job(a, ack_bits, kind="raw", value=ack_llrs, label=label)
    return a_bits, tb_bits
