import numpy as np

SOFT_MAX = 127


def buffer_positions(e, k0, ncb, filler_start, filler_end):
    """Circular-buffer position of every element of the rate-matched sequence e."""
    positions = np.arange(ncb, dtype=np.int64)
    keep = (positions < filler_start) | (positions >= filler_end)
    valid = positions[keep]
    start = int(np.searchsorted(valid, k0))
    return valid[(start + np.arange(e, dtype=np.int64)) % len(valid)]


def stream_to_element(e, qm):
    """Index into e of every stream LLR n (inverse of the bit interleaver)."""
    n = np.arange(e, dtype=np.int64)
    return (n % qm) * (e // qm) + n // qm


def stream_positions(e, qm, k0, ncb, filler_start, filler_end):
    return buffer_positions(e, k0, ncb, filler_start, filler_end)[stream_to_element(e, qm)]


def rate_match(cb_bits, e, qm, k0, ncb, filler_start, filler_end):
    """Transmitter side: stream-order bits f from the circular-buffer bits."""
    return np.asarray(cb_bits)[stream_positions(e, qm, k0, ncb, filler_start, filler_end)]


def recover(llrs, prior, qm, k0, ncb, filler_start, filler_end, zc):
    """Saturating rate recovery in stream order.

    Returns the soft buffer (Ncb values) and the touched column mask.
    """
    llrs = np.asarray(llrs, dtype=np.int32)
    soft = np.array(prior[:ncb], dtype=np.int32)
    e = len(llrs)
    if e == 0:
        return soft, 0
    pos = stream_positions(e, qm, k0, ncb, filler_start, filler_end)

    # Repeated positions must be added one at a time in stream order, so the
    # additions are applied in rounds of one occurrence per position.
    order = np.argsort(pos, kind="stable")
    sorted_pos = pos[order]
    group_start = np.r_[0, np.flatnonzero(np.diff(sorted_pos)) + 1]
    group_len = np.diff(np.r_[group_start, e])
    rank = np.arange(e) - np.repeat(group_start, group_len)
    for t in range(int(rank.max()) + 1):
        pick = order[rank == t]
        p = pos[pick]
        soft[p] = np.clip(soft[p] + llrs[pick], -SOFT_MAX, SOFT_MAX)

    touched = 0
    for col in np.unique(pos // zc).tolist():
        touched |= 1 << col
    return soft, touched
