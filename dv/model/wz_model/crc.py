import functools

import numpy as np

# generator polynomials without the leading x^L term
POLYS = {
    "24A": (24, 0x864CFB),
    "24B": (24, 0x800063),
    "16": (16, 0x1021),
    "11": (11, 0x621),
    "6": (6, 0x21),
}

# crc_sel_e encoding
CRC_SEL_NAMES = {0: "24A", 1: "24B", 2: "16"}


@functools.lru_cache(maxsize=None)
def _byte_table(name):
    width, poly = POLYS[name]
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    table = []
    for byte in range(256):
        reg = byte << (width - 8)
        for _ in range(8):
            reg = ((reg << 1) ^ poly) if reg & top else (reg << 1)
            reg &= mask
        table.append(reg)
    return table


def remainder(bits, name):
    """Remainder of the bit sequence (bit 0 first) with zero initial value."""
    width, poly = POLYS[name]
    mask = (1 << width) - 1
    top = 1 << (width - 1)
    bits = np.asarray(bits, dtype=np.uint8)
    whole = len(bits) // 8 * 8 if width >= 8 else 0
    table = _byte_table(name) if whole else None
    reg = 0
    for byte in np.packbits(bits[:whole]).tolist():
        reg = ((reg << 8) & mask) ^ table[(reg >> (width - 8)) ^ byte]
    for bit in bits[whole:].tolist():
        feedback = bool(reg & top) ^ bool(bit)
        reg = (reg << 1) & mask
        if feedback:
            reg ^= poly
    return reg


def attach(bits, name):
    """Bits followed by their CRC, most significant parity bit first."""
    width = POLYS[name][0]
    value = remainder(bits, name)
    parity = [(value >> (width - 1 - i)) & 1 for i in range(width)]
    return np.concatenate([np.asarray(bits, dtype=np.uint8), np.array(parity, dtype=np.uint8)])


def length(name):
    return POLYS[name][0] if name else 0
