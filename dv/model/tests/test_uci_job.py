import os
import struct
import sys

import numpy as np

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from wz_model import polar, scl, uci, uci_job  # noqa: E402

LLR_ADDR = 0x4000
PAYLOAD_ADDR = 0x8000

ST = dict(
    OK=0x00,
    DESC_ERR=0x01,
    BAD_ALIGN=0x1E,
    ABORTED=0x20,
    OUTPUT_ERR=0x21,
    SMALL_A=0x30,
    BAD_A=0x31,
    BAD_E=0x32,
    K_GT_E=0x33,
    LLR_ERR=0x34,
    DTX=0x35,
    CRC_FAIL=0x36,
)
DTX_0, DTX_1, CRC_FAIL_0, CRC_FAIL_1, LLR_ERR, OUT_ERR, ABORT_SEEN = (1 << bit for bit in range(7))


def fields(record):
    """Completion record by the specification's table, reserved bits checked
    zero. The expected values in the tests below are worked out from the code
    parameters, never taken from the job model."""
    assert len(record) == 32
    words = struct.unpack("<8I", record)
    assert words[1] >> 7 == 0 and words[3] & 0xF000F000 == 0
    assert words[4] >> 24 == 0 and words[5] >> 24 == 0
    return dict(
        tag=words[0] & 0xFFFF,
        status=words[0] >> 16 & 0xFF,
        c=words[0] >> 24,
        flags=words[1],
        written=words[2] & 0xFFFF,
        ring=words[2] >> 16,
        metric=(words[3] & 0xFFF, words[3] >> 16 & 0xFFF),
        mag=(words[4], words[5]),
        cookie=words[6] | words[7] << 32,
    )


def descriptor_bytes(tag, a, e_uci, llr_addr=LLR_ADDR, payload_addr=PAYLOAD_ADDR, cookie=0x1122334455667788):
    """64 bytes at the specification's offsets, with every ignored bit set."""
    data = bytearray(b"\xff" * 64)
    struct.pack_into("<I", data, 0x00, 0xFFFF0000 | tag)
    struct.pack_into("<I", data, 0x04, 0xFFFFF800 | a)
    struct.pack_into("<I", data, 0x08, e_uci)
    struct.pack_into("<Q", data, 0x10, 0xABCD << 48 | llr_addr)
    struct.pack_into("<Q", data, 0x18, 0xABCD << 48 | payload_addr)
    struct.pack_into("<Q", data, 0x38, cookie)
    return bytes(data)


def clean_memory(a, e_uci, rng, value=40):
    code = uci.validate(a, e_uci)[1]
    payload = rng.integers(0, 2, a).astype(np.uint8)
    coded = uci.encode_job(payload, code)
    memory = np.where(coded == 0, value, -value).astype(np.int64)
    if e_uci > len(memory):
        memory = np.concatenate([memory, rng.integers(-128, 128, e_uci - len(memory))])
    return payload, memory


def to_bytes(values):
    return (np.asarray(values, dtype=np.int64) & 0xFF).astype(np.uint8).tobytes()


def run(a, e_uci, memory, index=7, threshold=0, tag=0x5A5A, **events):
    desc = descriptor_bytes(tag, a, e_uci)
    return uci_job.run_job(index, desc, to_bytes(memory), threshold, uci_job.UciEvents(**events))


def test_descriptor_fields():
    desc = uci_job.UciDescriptor.unpack(descriptor_bytes(0x1234, 0x7FF, 0x80000001, cookie=5))
    assert (desc.tag, desc.a, desc.e_uci, desc.llr_addr, desc.payload_addr, desc.cookie) == (
        0x1234, 0x7FF, 0x80000001, LLR_ADDR, PAYLOAD_ADDR, 5
    )
    packed = uci_job.UciDescriptor(0x1234, 20, 1024, LLR_ADDR, PAYLOAD_ADDR, 9).pack()
    assert len(packed) == 64 and uci_job.UciDescriptor.unpack(packed) == uci_job.UciDescriptor(
        0x1234, 20, 1024, LLR_ADDR, PAYLOAD_ADDR, 9
    )


def test_clean_jobs():
    """A = 1013 odd with C = 2 (filler bit), and A = 20 with C = 1."""
    rng = np.random.default_rng(60)
    payload, memory = clean_memory(1013, 2201, rng)
    res = run(1013, 2201, memory)
    got = fields(res.record)
    # E_r = 1100 per segment, byte 2200 belongs to no segment
    assert got == dict(
        tag=0x5A5A, status=ST["OK"], c=2, flags=0, written=1013, ring=7, metric=(0, 0), mag=(44000, 44000),
        cookie=0x1122334455667788,
    )
    assert np.array_equal(res.payload_bits, payload)
    assert res.payload == np.packbits(payload).tobytes() and len(res.payload) == 127
    assert res.payload[-1] & 0x07 == 0
    assert res.llr_beats == 69 + 70 and res.irq == 0 and not res.halted
    assert res.counted == dict(rejected=0, blocks=2, crc_fail=0, dtx=0)

    # full-scale bytes, -128 clamped to -127 in MAG_SUM
    code = uci.validate(20, 1024)[1]
    payload = rng.integers(0, 2, 20).astype(np.uint8)
    memory = np.where(uci.encode_job(payload, code) == 0, 127, -128)
    res = run(20, 1024, memory, index=0xFFFF)
    got = fields(res.record)
    assert (got["status"], got["c"], got["written"], got["ring"]) == (ST["OK"], 1, 20, 0xFFFF)
    assert got["mag"] == (127 * 1024, 0)
    assert res.payload == np.packbits(payload).tobytes() and len(res.payload) == 3


def test_descriptor_read_error():
    res = run(20, 1024, np.zeros(1024), index=3, desc_err=True)
    assert fields(res.record) == dict(
        tag=0, status=ST["DESC_ERR"], c=0, flags=0, written=0, ring=3, metric=(0, 0), mag=(0, 0), cookie=0
    )
    assert res.payload == b"" and res.llr_beats == 0
    assert res.irq == uci_job.IRQ_DESC_ERR and res.counted["rejected"] == 1
    res = run(20, 1024, np.zeros(1024), desc_err=True, abort_before=0)
    assert fields(res.record)["flags"] == ABORT_SEEN and fields(res.record)["status"] == ST["DESC_ERR"]


def test_validation_codes():
    # (A, E_UCI, LLR_ADDR, PAYLOAD_ADDR): status and C worked out from the rules
    cases = [
        ((11, 1000, LLR_ADDR, PAYLOAD_ADDR), ST["SMALL_A"], 0),
        ((0, 0, 3, 5), ST["SMALL_A"], 0),
        ((1707, 20000, LLR_ADDR, PAYLOAD_ADDR), ST["BAD_A"], 0),
        ((20, 0, LLR_ADDR, PAYLOAD_ADDR), ST["BAD_E"], 1),
        ((20, 8193, LLR_ADDR, PAYLOAD_ADDR), ST["BAD_E"], 1),
        ((1013, 16386, LLR_ADDR, PAYLOAD_ADDR), ST["BAD_E"], 2),
        ((12, 20, LLR_ADDR, PAYLOAD_ADDR), ST["K_GT_E"], 1),
        ((1013, 1035, 1, 1), ST["K_GT_E"], 2),
        ((20, 1024, LLR_ADDR + 8, PAYLOAD_ADDR), ST["BAD_ALIGN"], 1),
        ((400, 4096, LLR_ADDR, PAYLOAD_ADDR + 1), ST["BAD_ALIGN"], 2),
    ]
    for (a, e_uci, llr_addr, payload_addr), status, c in cases:
        for abort in (None, 0):
            desc = descriptor_bytes(0x0102, a, e_uci, llr_addr, payload_addr, cookie=77)
            res = uci_job.run_job(9, desc, b"", 5, uci_job.UciEvents(abort_before=abort))
            flags = ABORT_SEEN if abort is not None else 0
            assert fields(res.record) == dict(
                tag=0x0102, status=status, c=c, flags=flags, written=0, ring=9, metric=(0, 0), mag=(0, 0), cookie=77
            ), (a, e_uci)
            assert res.payload == b"" and res.llr_beats == 0 and res.irq == uci_job.IRQ_REJECT

    # A is an 11-bit field, so 0x800 + 20 reads as 20
    rng = np.random.default_rng(61)
    payload, memory = clean_memory(20, 1024, rng)
    res = uci_job.run_job(0, descriptor_bytes(1, 0x800 | 20, 1024), to_bytes(memory))
    assert fields(res.record)["status"] == ST["OK"] and np.array_equal(res.payload_bits, payload)


def test_llr_read_error_at_a_beat():
    rng = np.random.default_rng(62)
    payload, memory = clean_memory(1013, 2201, rng)
    # segment 0 is bytes 0 to 1099 (beats 0 to 68), segment 1 bytes 1100 to
    # 2199 (beats 68 to 137), byte 2200 is not read
    cases = {0: 0, 40: 0, 68: 0, 69: 506, 137: 506}
    for beat, written in cases.items():
        res = run(1013, 2201, memory, llr_error_beats=(beat,))
        got = fields(res.record)
        assert got["status"] == ST["LLR_ERR"] and got["flags"] == LLR_ERR and got["written"] == written, beat
        assert got["mag"] == ((44000, 0) if written else (0, 0)) and got["metric"] == (0, 0)
        assert np.array_equal(res.payload_bits, payload[:written])
        assert len(res.payload) == -(-written // 8) and res.irq == uci_job.IRQ_LLR_ERR
    res = run(1013, 2201, memory, llr_error_beats=(138, 500))
    assert fields(res.record)["status"] == ST["OK"] and res.bits_written == 1013

    payload, memory = clean_memory(20, 1024, rng)
    assert fields(run(20, 1024, memory, llr_error_beats=(63,)).record)["written"] == 0
    assert fields(run(20, 1024, memory, llr_error_beats=(64,)).record)["status"] == ST["OK"]


def test_dtx_by_threshold_and_all_zero():
    code = uci.validate(20, 1024)[1]
    fives = np.full(1024, 5)
    res = run(20, 1024, fives, threshold=5)
    assert not fields(res.record)["flags"] & DTX_0  # 5 * 1024 is not below 5 * 1024
    res = run(20, 1024, fives, threshold=6)
    got = fields(res.record)
    assert (got["status"], got["flags"], got["written"], got["metric"], got["mag"]) == (
        ST["DTX"], DTX_0, 20, (0, 0), (5 * 1024, 0)
    )
    assert res.payload == bytes(3) and res.counted["dtx"] == 1 and res.counted["blocks"] == 0

    res = run(20, 1024, np.zeros(code.e_r), threshold=0)
    got = fields(res.record)
    assert (got["status"], got["flags"], got["mag"]) == (ST["DTX"], DTX_0, (0, 0)) and res.payload == bytes(3)

    # segment 0 all zero, segment 1 received
    rng = np.random.default_rng(63)
    payload, memory = clean_memory(1013, 2200, rng)
    memory[:1100] = 0
    res = run(1013, 2200, memory, threshold=0)
    got = fields(res.record)
    assert (got["status"], got["flags"], got["written"], got["mag"]) == (ST["DTX"], DTX_0, 1013, (0, 44000))
    assert not res.payload_bits[:506].any() and np.array_equal(res.payload_bits[506:], payload[506:])


def test_crc_failure():
    rng = np.random.default_rng(64)
    code = uci.validate(20, 1024)[1]
    failures = 0
    for _ in range(4):
        noise = uci.noise_bytes(code.e_r, rng, 4.0)
        res = run(20, 1024, noise)
        decoded = scl.decode(polar.Recovery(noise & 0xFF, code).llr, polar.construct(code), code.crc_name)
        got = fields(res.record)
        assert got["metric"] == (decoded.metric, 0) and got["mag"] == (int(np.abs(np.maximum(noise, -127)).sum()), 0)
        assert np.array_equal(res.payload_bits, decoded.bits[:20])
        if not decoded.crc_ok:
            failures += 1
            assert (got["status"], got["flags"]) == (ST["CRC_FAIL"], CRC_FAIL_0) and decoded.metric > 0
            assert res.counted["crc_fail"] == 1
    assert failures >= 3

    # segment 1 fails, and a DTX segment 0 takes precedence
    payload, memory = clean_memory(1013, 2200, rng)
    memory[1100:] = uci.noise_bytes(1100, rng, 4.0)
    res = run(1013, 2200, memory)
    got = fields(res.record)
    assert (got["status"], got["flags"], got["metric"][0]) == (ST["CRC_FAIL"], CRC_FAIL_1, 0) and got["metric"][1] > 0
    assert np.array_equal(res.payload_bits[:506], payload[:506])
    memory[:1100] = 0
    got = fields(run(1013, 2200, memory).record)
    assert (got["status"], got["flags"]) == (ST["DTX"], DTX_0 | CRC_FAIL_1)


def test_payload_write_error():
    rng = np.random.default_rng(65)
    payload, memory = clean_memory(1013, 2200, rng)
    # 127 payload bytes are beats 0 to 7
    res = run(1013, 2200, memory, out_error_beats=(7,))
    got = fields(res.record)
    assert (got["status"], got["flags"], got["written"]) == (ST["OUTPUT_ERR"], OUT_ERR, 1013)
    assert res.payload == np.packbits(payload).tobytes() and res.irq == uci_job.IRQ_OUT_ERR
    assert fields(run(1013, 2200, memory, out_error_beats=(8,)).record)["status"] == ST["OK"]

    # with an LLR read error in segment 1, 64 bytes (beats 0 to 3) are written
    res = run(1013, 2200, memory, llr_error_beats=(100,), out_error_beats=(3,))
    got = fields(res.record)
    assert (got["status"], got["flags"], got["written"]) == (ST["LLR_ERR"], LLR_ERR | OUT_ERR, 506)
    got = fields(run(1013, 2200, memory, llr_error_beats=(100,), out_error_beats=(4,)).record)
    assert got["flags"] == LLR_ERR

    # a job that writes nothing cannot fail a write
    got = fields(run(1013, 2200, memory, llr_error_beats=(0,), out_error_beats=(0,)).record)
    assert (got["status"], got["flags"], got["written"]) == (ST["LLR_ERR"], LLR_ERR, 0)


def test_abort_at_segment_boundary():
    rng = np.random.default_rng(66)
    payload, memory = clean_memory(1013, 2200, rng)
    for before, written, mag, beats in ((0, 0, (0, 0), 0), (1, 506, (44000, 0), 69), (2, 1013, (44000, 44000), 139)):
        res = run(1013, 2200, memory, abort_before=before)
        got = fields(res.record)
        assert (got["status"], got["flags"], got["written"], got["mag"]) == (
            ST["ABORTED"], ABORT_SEEN, written, mag
        ), before
        assert np.array_equal(res.payload_bits, payload[:written]) and res.llr_beats == beats
    payload, small = clean_memory(20, 1024, rng)
    got = fields(run(20, 1024, small, abort_before=1).record)
    assert (got["status"], got["written"]) == (ST["ABORTED"], 20)

    # an abort before segment 1 never reads its failing beat
    got = fields(run(1013, 2200, memory, abort_before=1, llr_error_beats=(100,)).record)
    assert (got["status"], got["flags"], got["written"]) == (ST["ABORTED"], ABORT_SEEN, 506)
    got = fields(run(1013, 2200, memory, abort_before=2, llr_error_beats=(100,)).record)
    assert (got["status"], got["flags"], got["written"]) == (ST["ABORTED"], ABORT_SEEN | LLR_ERR, 506)


def test_completion_write_error_and_ring():
    rng = np.random.default_rng(67)
    payload, memory = clean_memory(64, 2048, rng)
    clean = run(64, 2048, memory)
    res = run(64, 2048, memory, cmpl_write_error=True)
    assert res.record == clean.record and res.halted and res.irq == uci_job.IRQ_FATAL

    descs = [descriptor_bytes(i, 64, 2048) for i in range(3)]
    results = uci_job.run(descs, [to_bytes(memory)] * 3, 0, {1: uci_job.UciEvents(abort_before=0)})
    got = [fields(r.record) for r in results]
    assert [g["ring"] for g in got] == [0, 1, 2] and [g["tag"] for g in got] == [0, 1, 2]
    assert [g["status"] for g in got] == [ST["OK"], ST["ABORTED"], ST["OK"]]
