import numpy as np

NC = 1600


def _m_sequence(init_bits, taps, length):
    # x(n + 31) = sum of x(n + tap); 28 new values per step only depend on known ones
    seq = np.zeros(length + 31, dtype=np.uint8)
    seq[:31] = init_bits
    step = 28
    for n in range(0, length, step):
        count = min(step, length - n)
        acc = np.zeros(count, dtype=np.uint8)
        for tap in taps:
            acc ^= seq[n + tap : n + tap + count]
        seq[n + 31 : n + 31 + count] = acc
    return seq[:length]


def gold(c_init, length):
    """c(n) of TS 38.211 clause 5.2.1 for n = 0 to length - 1."""
    x1_init = np.zeros(31, dtype=np.uint8)
    x1_init[0] = 1
    x2_init = np.array([(c_init >> i) & 1 for i in range(31)], dtype=np.uint8)
    x1 = _m_sequence(x1_init, (0, 3), length + NC)
    x2 = _m_sequence(x2_init, (0, 1, 2, 3), length + NC)
    return x1[NC:] ^ x2[NC:]


def condition(raw_llrs, c_init, received, descramble=True):
    """Clamp and descramble a job's LLRs.

    received marks LLRs taken from the stream, the rest are zero fill. With
    descramble False (DESCR_OFF set) the LLRs are only clamped.
    """
    llrs = np.maximum(np.asarray(raw_llrs, dtype=np.int32), -127)
    llrs = np.where(received, llrs, 0)
    if not descramble:
        return llrs
    seq = gold(c_init, len(llrs))
    return np.where(seq == 1, -llrs, llrs)
