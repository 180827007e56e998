import dataclasses

import numpy as np

from . import scramble

RE_NONE = 0
RE_DATA = 1
RE_ACK = 2


@dataclasses.dataclass
class Layout:
    symbols: int = 14
    dmrs: tuple = (2, 11)
    subcarriers: int = 48
    qm: int = 2
    layers: int = 1

    @property
    def bits_per_re(self):
        return self.qm * self.layers

    @property
    def capacity(self):
        """Bits of the multiplexed codeword."""
        return (self.symbols - len(self.dmrs)) * self.subcarriers * self.bits_per_re


def re_map(layout, ack_bits):
    """Symbols x subcarriers grid of RE_NONE, RE_DATA and RE_ACK.

    HARQ-ACK of more than two bits without CSI or PT-RS, as TS 38.212 section
    6.2.7 places it: from the first symbol after the first DMRS symbol on, a
    whole symbol while at least M_sc REs remain, then the remaining REs at
    subcarriers j * floor(M_sc / remaining). DMRS symbols carry neither data
    nor UCI, and data takes every other RE.
    """
    assert ack_bits % layout.bits_per_re == 0
    grid = np.full((layout.symbols, layout.subcarriers), RE_DATA, dtype=np.int8)
    grid[list(layout.dmrs), :] = RE_NONE
    left = ack_bits // layout.bits_per_re
    symbol = min(layout.dmrs) + 1
    while left:
        if symbol >= layout.symbols:
            raise ValueError("HARQ-ACK does not fit after the first DMRS symbol")
        if symbol not in layout.dmrs:
            if left >= layout.subcarriers:
                chosen = np.arange(layout.subcarriers)
            else:
                step = layout.subcarriers // left
                chosen = step * np.arange(left)
            grid[symbol, chosen] = RE_ACK
            left -= len(chosen)
        symbol += 1
    return grid


def positions(layout, ack_bits):
    """Codeword indices of the data bits and of the HARQ-ACK bits, each in order.

    The codeword runs over symbols, then subcarriers, and each RE carries
    LAYERS * QM consecutive bits.
    """
    kinds = np.repeat(re_map(layout, ack_bits).reshape(-1), layout.bits_per_re)
    kinds = kinds[kinds != RE_NONE]
    return np.flatnonzero(kinds == RE_DATA), np.flatnonzero(kinds == RE_ACK)


def multiplex(data_bits, ack_bits, layout):
    data_pos, ack_pos = positions(layout, len(ack_bits))
    assert len(data_bits) == len(data_pos)
    codeword = np.zeros(layout.capacity, dtype=np.uint8)
    codeword[data_pos] = data_bits
    codeword[ack_pos] = ack_bits
    return codeword


def split(llrs, layout, ack_bits):
    """Data and HARQ-ACK LLRs of a multiplexed codeword, in their own orders."""
    data_pos, ack_pos = positions(layout, ack_bits)
    llrs = np.asarray(llrs)
    return llrs[data_pos], llrs[ack_pos]


def demultiplex(llrs, layout, ack_bits, c_init):
    """Descramble the whole codeword from c_init, then split it (the DESCR_OFF path).

    -128 is clamped to -127 before the sign change, as on the stream.
    """
    clean = np.maximum(np.asarray(llrs, dtype=np.int32), -127)
    sequence = scramble.gold(c_init, len(clean))
    return split(np.where(sequence == 1, -clean, clean), layout, ack_bits)
