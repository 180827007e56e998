import struct
import zlib

import numpy as np

MAGIC = 0x51485A57
HEADER_BYTES = 32
LINE_STRIDE = 512
BEAT_BYTES = 32
STRIDE = 36864


def image_base(harq_base, r):
    return harq_base + STRIDE * r


def line_offset(j):
    return LINE_STRIDE * (j + 1)


def data_beats(zc):
    return -(-zc // BEAT_BYTES)


def line_bytes(zc):
    return (data_beats(zc) + 1) * BEAT_BYTES


def pack_header(harq_id, bg2, valid, zc, ncb, kp, r, bitmap):
    head = struct.pack(
        "<4I",
        MAGIC,
        (harq_id & 0xFFFF) | (bg2 & 1) << 16 | (valid & 1) << 17,
        (zc & 0x1FF) | (ncb & 0xFFFF) << 16,
        (kp & 0x3FFF) | (r & 0xFF) << 16,
    )
    head += (bitmap & ((1 << 66) - 1)).to_bytes(12, "little")
    return head + struct.pack("<I", zlib.crc32(head))


def unpack_header(raw):
    words = struct.unpack("<8I", raw)
    return {
        "magic": words[0],
        "harq_id": words[1] & 0xFFFF,
        "bg2": (words[1] >> 16) & 1,
        "valid": (words[1] >> 17) & 1,
        "zc": words[2] & 0x1FF,
        "ncb": words[2] >> 16,
        "kp": words[3] & 0x3FFF,
        "r": (words[3] >> 16) & 0xFF,
        "bitmap": int.from_bytes(raw[16:28], "little") & ((1 << 66) - 1),
        "crc_ok": zlib.crc32(raw[:28]) == words[7],
    }


def pack_line(values, zc, harq_id, r, j):
    data = np.zeros(data_beats(zc) * BEAT_BYTES, dtype=np.uint8)
    data[:zc] = np.asarray(values, dtype=np.int64) & 0xFF
    data = data.tobytes()
    ids = struct.pack("<HBB", harq_id & 0xFFFF, r & 0xFF, j & 0xFF)
    meta = struct.pack("<I", zlib.crc32(data + ids)) + ids + bytes(24)
    return data + meta


def unpack_line(raw, zc, harq_id, r, j):
    """Soft values of a line, or None when its CRC or meta word does not match or its
    reserved meta words 2 to 7 are not zero."""
    size = data_beats(zc) * BEAT_BYTES
    data, meta = raw[:size], raw[size : size + BEAT_BYTES]
    ids = struct.pack("<HBB", harq_id & 0xFFFF, r & 0xFF, j & 0xFF)
    if meta != struct.pack("<I", zlib.crc32(data + ids)) + ids + bytes(BEAT_BYTES - 8):
        return None
    return np.frombuffer(data[:zc], dtype=np.int8).astype(np.int32)
