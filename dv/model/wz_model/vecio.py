import os

import numpy as np

LANES = 384


def lanes_hex(values, lanes=LANES):
    """8-bit values as one hex word, lane 0 in the least significant byte."""
    data = np.zeros(lanes, dtype=np.uint8)
    values = np.asarray(values, dtype=np.int64)
    data[: len(values)] = (values & 0xFF).astype(np.uint8)
    return data[::-1].tobytes().hex()


def bits_hex(bits, width=LANES):
    """Bit vector as hex, bit 0 at the right-hand end."""
    data = np.zeros(width, dtype=np.uint8)
    data[: len(bits)] = bits
    return np.packbits(data, bitorder="little")[::-1].tobytes().hex()


def buffer_columns(soft, zc, cols=66):
    """Split circular-buffer soft values into per-column lane vectors."""
    out = np.zeros((cols, zc), dtype=np.int32)
    flat = out.reshape(-1)
    flat[: len(soft)] = soft
    return out


def open_out(directory, name):
    os.makedirs(directory, exist_ok=True)
    return open(os.path.join(directory, name), "w", encoding="ascii")
