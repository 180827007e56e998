#!/usr/bin/env python3
"""Builds the wz_harq bench script and its expected HARQ images.

Images follow the HARQ section of the interface specification. CRCs come from
zlib.crc32, and nothing here is derived from the RTL.
"""
import random
import struct
import sys
import zlib

STRIDE = 36864
LINE_BYTES = 512
MAGIC = 0x5148_5A57
BF_DTX = 0
BF_ABORTED = 1
BUSY_MIN = 90
STREAMS = (
    ("stream_zc384", 384, 25344, 8448, 6, 66),
    ("stream_zc64", 64, 4224, 1400, 64, 66),
    ("stream_zc64_24", 64, 4224, 1400, 40, 24),
)


def crc32(data):
    return zlib.crc32(data) & 0xFFFF_FFFF


def data_beats(zc):
    return (zc + 31) // 32


def header_bytes(harq_id, bg2, valid, zc, ncb, kp, blk, bitmap):
    words = [
        MAGIC,
        harq_id | (bg2 << 16) | (valid << 17),
        zc | (ncb << 16),
        kp | (blk << 16),
        bitmap & 0xFFFF_FFFF,
        (bitmap >> 32) & 0xFFFF_FFFF,
        (bitmap >> 64) & 0xFFFF_FFFF,
    ]
    body = b"".join(struct.pack("<I", w) for w in words)
    return body + struct.pack("<I", crc32(body))


def line_beats(harq_id, blk, col, beats):
    tail = struct.pack("<HBB", harq_id, blk, col)
    meta = struct.pack("<I", crc32(b"".join(beats) + tail)) + tail + bytes(24)
    return beats + [meta]


def mask_lanes(beats, zc):
    out = []
    for k, beat in enumerate(beats):
        out.append(bytes(b if 32 * k + i < zc else 0 for i, b in enumerate(beat)))
    return out


def hexbeat(beat):
    return beat[::-1].hex()


class Job:
    def __init__(self, slot, idx, base, combine, harq_id, bg2, zc, ncb, kp,
                 busy=1, accepted=1):
        self.slot, self.idx, self.base = slot, idx, base
        self.combine, self.harq_id, self.bg2 = combine, harq_id, bg2
        self.zc, self.ncb, self.kp = zc, ncb, kp
        self.busy, self.accepted = busy, accepted

    def image(self, blk):
        return self.base + STRIDE * blk


class Case:
    def __init__(self, name, rng):
        self.rng = rng
        self.cmds = [f"case {name}"]
        self.mem = {}
        self.werr = {}  # address to the failing write number, None for every write
        self.writes = {}

    def put(self, addr, beat):
        self.mem[addr] = beat
        self.cmds.append(f"mem {addr:012x} {hexbeat(beat)}")

    def job(self, job):
        self.cmds.append(
            f"job {job.slot} {job.idx:x} {job.busy} {job.accepted} {job.combine} "
            f"{job.bg2} {job.harq_id:x} {job.base:012x} {job.zc:x} {job.ncb:x} {job.kp:x}")

    def rand_beats(self, zc, garbage=False):
        beats = [bytes(self.rng.randrange(256) for _ in range(32))
                 for _ in range(data_beats(zc))]
        return beats if garbage else mask_lanes(beats, zc)

    def write_image(self, job, blk, valid, bitmap, harq_id=None, lines=None, header_blk=None):
        """Places a prior image in memory and returns its line contents."""
        hid = job.harq_id if harq_id is None else harq_id
        hblk = blk if header_blk is None else header_blk
        self.put(job.image(blk), header_bytes(hid, job.bg2, valid, job.zc, job.ncb,
                                              job.kp, hblk, bitmap))
        contents = {}
        for col in range(66):
            if bitmap >> col & 1:
                beats = lines[col] if lines and col in lines else self.rand_beats(job.zc)
                contents[col] = beats
                for k, beat in enumerate(line_beats(hid, blk, col, beats)):
                    self.put(job.image(blk) + LINE_BYTES * (col + 1) + 32 * k, beat)
        return contents

    def write_error(self, addr, number=None):
        self.werr[addr] = number
        if number is None:
            self.cmds.append(f"werr {addr:012x}")
        else:
            self.cmds.append(f"werr_nth {addr:012x} {number}")

    def prefill(self, rob, buf, job, blk, clear, prior=None):
        self.cmds.append(f"pf {rob} {buf} {job.slot} {job.idx:x} {blk:x} {clear}")
        if prior is not None:
            self.expect_buffer(buf, prior)

    def expect_buffer(self, buf, prior):
        for col, beats in prior.items():
            for k, beat in enumerate(beats):
                self.cmds.append(f"sb_expect {buf} {col:x} {k:x} {hexbeat(beat)}")

    def writeback(self, rob, buf, job, blk, touched, flags, prior_state, prior_map,
                  done_flags):
        """Fills the touched columns, then computes the expected write-back."""
        new = {}
        for col in touched:
            beats = self.rand_beats(job.zc, garbage=True)
            new[col] = mask_lanes(beats, job.zc)
            for k, beat in enumerate(beats):
                self.cmds.append(f"sb_write {buf} {col:x} {k:x} {hexbeat(beat)}")
        touched_map = sum(1 << c for c in touched)
        self.cmds.append(f"wb {rob} {buf} {job.slot} {job.idx:x} {blk:x} {flags:x} "
                         f"{touched_map:x}")
        self.cmds.append("done {} {} {} {}".format(rob, *done_flags))

        image = job.image(blk)
        dtx_abort = flags & ((1 << BF_DTX) | (1 << BF_ABORTED))
        invalid = header_bytes(job.harq_id, job.bg2, 0, job.zc, job.ncb, job.kp, blk, 0)
        wr_err = False

        def write(addr, *beats):
            nonlocal wr_err
            number = self.writes.get(addr, 0) + 1
            self.writes[addr] = number
            if addr in self.werr and self.werr[addr] in (None, number):
                wr_err = True
                return
            for k, beat in enumerate(beats):
                self.mem[addr + 32 * k] = beat

        if job.combine and dtx_abort:
            pass
        elif (job.combine and prior_state == "integrity") or dtx_abort or not touched:
            write(image, invalid)
        else:
            write(image, invalid)
            for col in touched:
                write(image + LINE_BYTES * (col + 1),
                      *line_beats(job.harq_id, blk, col, new[col]))
            if wr_err:
                write(image, invalid)
            else:
                write(image, header_bytes(job.harq_id, job.bg2, 1, job.zc, job.ncb,
                                          job.kp, blk, touched_map | prior_map))
        assert done_flags[2] == int(wr_err), "case table disagrees with the write errors"

    def finish(self):
        self.cmds.append("wait_done")
        for addr in sorted(self.mem):
            self.cmds.append(f"final {addr:012x} {hexbeat(self.mem[addr])}")
        self.cmds.append("endcase")
        return self.cmds


def build(rng):
    cases = []

    # Flush of a few columns at the largest and a small lifting size
    c = Case("flush_zc384", rng)
    job = Job(0, 0x20, 0x1_0000_0000, 0, 0x1234, 0, 384, 25344, 8448)
    c.job(job)
    c.write_image(job, 0, 1, 0b111)  # stale image from an earlier TB
    c.prefill(0, 0, job, 0, 0)
    c.writeback(0, 0, job, 0, [0, 5, 23, 65], 0, "none", 0, (0, 0, 0))
    cases.append(c.finish())

    c = Case("flush_zc36", rng)
    job = Job(3, 0x21, 0x2_0040_0000, 0, 0x0BEE, 1, 36, 1800, 352)
    c.job(job)
    c.prefill(2, 1, job, 2, 0)
    c.writeback(2, 1, job, 2, [1, 2, 40], 0, "none", 0, (0, 0, 0))
    cases.append(c.finish())

    # Combine onto a usable prior
    c = Case("combine_valid", rng)
    job = Job(1, 0x30, 0x3_0000_0000, 1, 0x0042, 0, 208, 13728, 4520)
    c.job(job)
    prior_map = (1 << 2) | (1 << 3) | (1 << 10)
    prior = c.write_image(job, 1, 1, prior_map)
    c.prefill(5, 2, job, 1, 0, prior)
    c.writeback(5, 2, job, 1, [3, 11], 0, "usable", prior_map, (0, 0, 0))
    cases.append(c.finish())

    # Header written for another HARQ_ID
    c = Case("combine_other_id", rng)
    job = Job(2, 0x31, 0x3_1000_0000, 1, 0x0043, 0, 64, 4224, 1400)
    c.job(job)
    c.write_image(job, 0, 1, 0b1100, harq_id=0x0099)
    c.prefill(1, 3, job, 0, 1)
    c.writeback(1, 3, job, 0, [0, 1], 0, "absent", 0, (1, 0, 0))
    cases.append(c.finish())

    # Header of another code block at this block's image
    c = Case("combine_other_block", rng)
    job = Job(2, 0x32, 0x3_2000_0000, 1, 0x0044, 1, 15, 750, 140)
    c.job(job)
    c.write_image(job, 2, 1, 0b1, header_blk=3)
    c.prefill(6, 0, job, 2, 1)
    c.writeback(6, 0, job, 2, [0, 1, 2], 0, "absent", 0, (1, 0, 0))
    cases.append(c.finish())

    # SLVERR on one line read
    c = Case("line_slverr", rng)
    job = Job(4, 0x40, 0x4_0000_0000, 1, 0x0777, 0, 96, 6336, 2000)
    c.job(job)
    c.write_image(job, 0, 1, (1 << 1) | (1 << 4) | (1 << 7))
    c.cmds.append(f"rerr {job.image(0) + LINE_BYTES * 5:012x}")
    c.prefill(3, 0, job, 0, 1)
    c.writeback(3, 0, job, 0, [1, 2], 0, "integrity", 0, (0, 1, 0))
    cases.append(c.finish())

    # Corrupted line data under an unchanged CRC
    c = Case("line_crc_bad", rng)
    job = Job(5, 0x41, 0x4_1000_0000, 1, 0x0778, 1, 52, 2600, 500)
    c.job(job)
    c.write_image(job, 3, 1, (1 << 0) | (1 << 9))
    addr = job.image(3) + LINE_BYTES * 10 + 32
    beat = bytearray(c.mem[addr])
    beat[3] ^= 0x10
    c.put(addr, bytes(beat))
    c.prefill(4, 1, job, 3, 1)
    c.writeback(4, 1, job, 3, [0, 4], 0, "integrity", 0, (0, 1, 0))
    cases.append(c.finish())

    # Corrupted header CRC
    c = Case("header_crc_bad", rng)
    job = Job(6, 0x42, 0x4_2000_0000, 1, 0x0779, 0, 32, 2112, 600)
    c.job(job)
    c.write_image(job, 0, 1, 0b1)
    beat = bytearray(c.mem[job.image(0)])
    beat[28] ^= 0x01
    c.put(job.image(0), bytes(beat))
    c.prefill(6, 2, job, 0, 1)
    c.writeback(6, 2, job, 0, [0], 0, "integrity", 0, (0, 1, 0))
    cases.append(c.finish())

    # Write error on a line, the header ends invalid
    c = Case("write_error", rng)
    job = Job(7, 0x50, 0x5_0000_0000, 0, 0x0555, 0, 128, 8448, 2800)
    c.job(job)
    c.write_error(job.image(0) + LINE_BYTES * 7)
    c.prefill(7, 3, job, 0, 0)
    c.writeback(7, 3, job, 0, [2, 6, 8], 0, "none", 0, (0, 0, 1))
    cases.append(c.finish())

    # DTX in flush mode invalidates a stale image
    c = Case("dtx_flush", rng)
    job = Job(0, 0x60, 0x6_0000_0000, 0, 0x0666, 0, 384, 25344, 8448)
    c.job(job)
    c.write_image(job, 0, 1, 0b11)
    c.prefill(0, 0, job, 0, 0)
    c.writeback(0, 0, job, 0, [], 1 << BF_DTX, "none", 0, (0, 0, 0))
    cases.append(c.finish())

    # DTX in combine mode keeps the image
    c = Case("dtx_combine", rng)
    job = Job(1, 0x61, 0x6_1000_0000, 1, 0x0667, 0, 160, 10560, 3300)
    c.job(job)
    prior_map = 0b101
    prior = c.write_image(job, 0, 1, prior_map)
    c.prefill(1, 1, job, 0, 0, prior)
    c.writeback(1, 1, job, 0, [], 1 << BF_DTX, "usable", prior_map, (0, 0, 0))
    cases.append(c.finish())

    # Two blocks of one job with their write-backs overlapping
    c = Case("two_blocks", rng)
    job = Job(2, 0x70, 0x7_0000_0000, 1, 0x0700, 0, 384, 25344, 8448)
    c.job(job)
    prior0_map = (1 << 40) - 1
    prior0 = c.write_image(job, 0, 1, prior0_map)
    c.write_image(job, 1, 0, 0)
    c.cmds.append("latency 60 120")
    c.cmds.append("reads_required 32")
    c.prefill(2, 0, job, 0, 0, prior0)
    c.prefill(3, 1, job, 1, 1)
    c.writeback(2, 0, job, 0, list(range(0, 24)), 0, "usable", prior0_map, (0, 0, 0))
    c.writeback(3, 1, job, 1, list(range(10, 30)), 0, "absent", 0, (1, 0, 0))
    cases.append(c.finish())

    # Aborted combine blocks fill the ring behind a block still writing lines
    c = Case("abort_behind_lines", rng)
    flush = Job(3, 0x90, 0xB_0000_0000, 0, 0x0B00, 0, 384, 25344, 8448)
    aborted = Job(4, 0x91, 0xC_0000_0000, 1, 0x0C00, 0, 384, 25344, 8448)
    c.job(flush)
    c.job(aborted)
    c.cmds.append("latency 60 120")
    c.prefill(0, 0, flush, 0, 0)
    for blk in range(3):
        c.prefill(blk + 1, blk + 1, aborted, blk, 1)
    c.writeback(0, 0, flush, 0, list(range(0, 30)), 0, "none", 0, (0, 0, 0))
    for blk in range(3):
        c.writeback(blk + 1, blk + 1, aborted, blk, [], 1 << BF_ABORTED, "absent", 0,
                    (1, 0, 0))
    cases.append(c.finish())

    # An earlier busy job with the same base holds the read
    c = Case("same_base_read", rng)
    earlier = Job(0, 0x80, 0x8_0000_0000, 0, 0x0800, 0, 64, 4224, 1400)
    job = Job(1, 0x81, 0x8_0000_0000, 1, 0x0800, 0, 64, 4224, 1400)
    other = Job(2, 0x7F, 0x9_0000_0000, 0, 0x0801, 0, 64, 4224, 1400)
    c.job(earlier)
    c.job(job)
    c.job(other)
    prior = c.write_image(job, 0, 1, 0b110)
    c.cmds.append(f"release 0 400 {job.image(0):012x}")
    c.prefill(0, 0, job, 0, 0, prior)
    c.writeback(0, 0, job, 0, [1, 5], 0, "usable", 0b110, (0, 0, 0))
    cases.append(c.finish())

    # The same wait holds the write of a flush job
    c = Case("same_base_write", rng)
    earlier = Job(6, 0xFFFF, 0xA_0000_0000, 1, 0x0900, 1, 20, 1000, 176)
    job = Job(7, 0x0000, 0xA_0000_0000, 0, 0x0900, 1, 20, 1000, 176)
    c.job(earlier)
    c.job(job)
    c.cmds.append(f"release 6 300 {job.image(0):012x}")
    c.prefill(4, 3, job, 0, 0)
    c.writeback(4, 3, job, 0, [0, 3], 0, "none", 0, (0, 0, 0))
    cases.append(c.finish())

    # SLVERR on a line write of a combine block, the header ends invalid
    c = Case("line_write_slverr", rng)
    job = Job(0, 0xB0, 0xE_0000_0000, 1, 0x0E00, 0, 96, 6336, 2000)
    c.job(job)
    prior = c.write_image(job, 1, 1, 0b1100)
    c.write_error(job.image(1) + LINE_BYTES * 9)
    c.prefill(2, 1, job, 1, 0, prior)
    c.writeback(2, 1, job, 1, [3, 8, 20], 0, "usable", 0b1100, (0, 0, 1))
    cases.append(c.finish())

    # SLVERR on the first header write, the lines and an invalid header follow
    c = Case("header_write_slverr", rng)
    job = Job(1, 0xB1, 0xE_1000_0000, 0, 0x0E01, 1, 72, 3600, 700)
    c.job(job)
    c.write_image(job, 0, 1, 0b10)
    c.write_error(job.image(0), 1)
    c.prefill(4, 2, job, 0, 0)
    c.writeback(4, 2, job, 0, [0, 4], 0, "none", 0, (0, 0, 1))
    cases.append(c.finish())

    # SLVERR on the final header write leaves the invalid header in place
    c = Case("final_header_slverr", rng)
    job = Job(2, 0xB2, 0xE_2000_0000, 1, 0x0E02, 0, 256, 16896, 5600)
    c.job(job)
    prior = c.write_image(job, 2, 1, 0b101)
    c.write_error(job.image(2), 2)
    c.prefill(5, 3, job, 2, 0, prior)
    c.writeback(5, 3, job, 2, [1], 0, "usable", 0b101, (0, 0, 1))
    cases.append(c.finish())

    # Job aborted while its first block writes back, its later blocks keep their images
    c = Case("abort_during_writeback", rng)
    job = Job(3, 0xB3, 0xE_3000_0000, 1, 0x0E03, 0, 384, 25344, 8448)
    c.job(job)
    c.cmds.append("latency 60 120")
    priors = [c.write_image(job, blk, 1, 0b111 << blk) for blk in range(3)]
    for blk in range(3):
        c.prefill(blk, blk, job, blk, 0)
    for blk in range(3):
        c.expect_buffer(blk, priors[blk])
    c.writeback(0, 0, job, 0, list(range(4, 20)), 0, "usable", 0b111, (0, 0, 0))
    c.cmds.append(f"abort {job.slot} {job.image(0):012x}")
    c.writeback(1, 1, job, 1, [0, 1], 1 << BF_ABORTED, "usable", 0b1110, (0, 0, 0))
    c.writeback(2, 2, job, 2, [], 1 << BF_ABORTED, "usable", 0b11100, (0, 0, 0))
    cases.append(c.finish())

    # SLVERR on a header read ahead of the lines of the block before it
    c = Case("readahead_header_slverr", rng)
    job = Job(4, 0xB4, 0xE_4000_0000, 1, 0x0E04, 0, 384, 25344, 8448)
    c.job(job)
    c.cmds.append("latency 60 120")
    prior0 = c.write_image(job, 0, 1, (1 << 30) - 1)
    c.write_image(job, 1, 1, 0b11)
    prior2 = c.write_image(job, 2, 1, 0b1001)
    c.cmds.append(f"rerr {job.image(1):012x}")
    for blk, clear in ((0, 0), (1, 1), (2, 0)):
        c.prefill(blk + 3, blk, job, blk, clear)
    c.expect_buffer(0, prior0)
    c.expect_buffer(2, prior2)
    c.writeback(3, 0, job, 0, [31], 0, "usable", (1 << 30) - 1, (0, 0, 0))
    c.writeback(4, 1, job, 1, [0, 5], 0, "integrity", 0, (0, 1, 0))
    c.writeback(5, 2, job, 2, [3], 0, "usable", 0b1001, (0, 0, 0))
    cases.append(c.finish())

    # A header held by the same-base wait holds the header issuer, not the lines ahead
    c = Case("readahead_wait", rng)
    ahead = Job(0, 0xC0, 0xF_0000_0000, 1, 0x0F00, 0, 384, 25344, 8448)
    earlier = Job(1, 0xC1, 0xF_1000_0000, 0, 0x0F01, 0, 64, 4224, 1400)
    held = Job(2, 0xC2, 0xF_1000_0000, 1, 0x0F01, 0, 64, 4224, 1400)
    behind = Job(3, 0xC3, 0xF_2000_0000, 1, 0x0F02, 0, 64, 4224, 1400)
    for j in (ahead, earlier, held, behind):
        c.job(j)
    prior_ahead = c.write_image(ahead, 0, 1, (1 << 20) - 1)
    prior_held = c.write_image(held, 0, 1, 0b110)
    prior_behind = c.write_image(behind, 0, 1, 0b11)
    c.cmds.append(f"release 1 1500 {held.image(0):012x}")
    c.prefill(0, 0, ahead, 0, 0)
    c.prefill(1, 1, held, 0, 0)
    c.prefill(2, 2, behind, 0, 0)
    c.expect_buffer(0, prior_ahead)
    c.cmds.append("check_held")
    c.expect_buffer(1, prior_held)
    c.expect_buffer(2, prior_behind)
    c.writeback(0, 0, ahead, 0, [0], 0, "usable", (1 << 20) - 1, (0, 0, 0))
    c.writeback(1, 1, held, 0, [1, 5], 0, "usable", 0b110, (0, 0, 0))
    c.writeback(2, 2, behind, 0, [7], 0, "usable", 0b11, (0, 0, 0))
    cases.append(c.finish())

    # A wait held across a prefill and then across a write-back
    c = Case("wait_held", rng)
    job = Job(5, 0xD0, 0x10_0000_0000, 1, 0x1000, 0, 96, 6336, 2000)
    c.job(job)
    prior_map = 0b1011
    prior = c.write_image(job, 0, 1, prior_map)
    c.cmds.append(f"hold {job.slot} 400 0 {job.image(0):012x}")
    c.prefill(1, 2, job, 0, 0, prior)
    c.cmds.append(f"hold {job.slot} 400 0 {job.image(0):012x}")
    c.writeback(1, 2, job, 0, [0, 6], 0, "usable", prior_map, (0, 0, 0))
    cases.append(c.finish())

    # A wait raised between the answer to the invalid header and the lines
    c = Case("wait_raised_mid_block", rng)
    job = Job(6, 0xD1, 0x10_1000_0000, 0, 0x1001, 1, 128, 8448, 2800)
    c.job(job)
    c.prefill(2, 3, job, 1, 0)
    c.writeback(2, 3, job, 1, [2, 3, 30, 31], 0, "none", 0, (0, 0, 0))
    c.cmds.append(f"hold {job.slot} 300 1 {job.image(1):012x}")
    cases.append(c.finish())

    # A wait raised while the only line write is in flight holds the final header
    c = Case("wait_before_final_header", rng)
    job = Job(7, 0xD2, 0x10_2000_0000, 0, 0x1002, 0, 384, 25344, 8448)
    c.job(job)
    c.cmds.append("latency 60 120")
    c.prefill(3, 0, job, 0, 0)
    c.writeback(3, 0, job, 0, [4], 0, "none", 0, (0, 0, 0))
    c.cmds.append(f"hold {job.slot} 300 2 {job.image(0):012x}")
    cases.append(c.finish())

    # A flush job aborted at entry (empty blocks with the abort flag) behind an earlier job on
    # its base that left a valid image. Its headers are written invalid after the same-base
    # wait, so the combine retransmission behind it finds no prior.
    c = Case("abort_at_entry_flush", rng)
    earlier = Job(0, 0x120, 0x12_0000_0000, 1, 0x1200, 0, 64, 4224, 1400)
    flush = Job(1, 0x121, 0x12_0000_0000, 0, 0x1200, 0, 64, 4224, 1400)
    retx = Job(2, 0x122, 0x12_0000_0000, 1, 0x1200, 0, 64, 4224, 1400)
    for j in (earlier, flush, retx):
        c.job(j)
    for blk in range(2):
        c.write_image(earlier, blk, 1, 0b1111 << blk)
    c.cmds.append(f"release 0 300 {flush.image(0):012x}")
    c.cmds.append("release_done 1 2")
    for blk in range(2):
        c.prefill(blk, blk, flush, blk, 0)
    for blk in range(2):
        c.writeback(blk, blk, flush, blk, [], 1 << BF_ABORTED, "none", 0, (0, 0, 0))
    for blk in range(2):
        c.prefill(blk + 2, blk + 2, retx, blk, 1)
    c.writeback(2, 2, retx, 0, [0, 5], 0, "absent", 0, (1, 0, 0))
    c.writeback(3, 3, retx, 1, [1, 2, 9], 0, "absent", 0, (1, 0, 0))
    cases.append(c.finish())

    # Back-to-back combine blocks against full priors, four blocks ahead
    for name, zc, ncb, kp, blocks, cols in STREAMS:
        c = Case(name, rng)
        job = Job(1, 0xA0, 0xD_0000_0000, 1, 0x0D00, 0, zc, ncb, kp)
        c.job(job)
        c.cmds.append("latency 100 100")
        c.cmds.append("memory_fixed")
        c.cmds.append(f"busy_min {BUSY_MIN}")
        c.cmds.append("reads_required 32")
        full_map = (1 << cols) - 1
        priors = [c.write_image(job, blk, 1, full_map) for blk in range(blocks)]
        for blk in range(min(4, blocks)):
            c.prefill(blk % 8, blk % 4, job, blk, 0)
        for blk in range(blocks):
            c.expect_buffer(blk % 4, priors[blk])
            c.writeback(blk % 8, blk % 4, job, blk, [], 1 << BF_DTX, "usable", full_map,
                        (0, 0, 0))
            if blk + 4 < blocks:
                c.prefill((blk + 4) % 8, (blk + 4) % 4, job, blk + 4, 0)
        cases.append(c.finish())

    return cases


def main():
    rng = random.Random(int(sys.argv[2]) if len(sys.argv) > 2 else 1)
    with open(sys.argv[1], "w", encoding="ascii") as out:
        for case in build(rng):
            out.write("\n".join(case) + "\n")
        out.write("end\n")


if __name__ == "__main__":
    main()
