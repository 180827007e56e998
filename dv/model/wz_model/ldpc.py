import dataclasses

import numpy as np

from . import crc, tables

POST_MAX = 511
MAG_MAX = 63
FILLER_VALUE = 511


def _shift(vec, s):
    return np.roll(vec, -int(s))


def encode(info, bg2, zc):
    """Codeword of (columns x Zc) bits from the K systematic bits (filler as 0)."""
    num_rows, num_cols, sys_cols = tables.graph_dims(bg2)
    rows = tables.lifted_rows(bg2, zc)
    cw = np.zeros((num_cols, zc), dtype=np.uint8)
    cw[:sys_cols] = np.asarray(info, dtype=np.uint8).reshape(sys_cols, zc)

    # core parity column sys_cols from the sum of rows 0 to 3
    total = np.zeros(zc, dtype=np.uint8)
    col_shifts = []
    for row in range(4):
        cols, shifts, _ = rows[row]
        for col, s in zip(cols, shifts):
            if col < sys_cols:
                total ^= _shift(cw[col], s)
            elif col == sys_cols:
                col_shifts.append(int(s))
    odd = [s for s in set(col_shifts) if col_shifts.count(s) % 2]
    assert len(odd) == 1
    cw[sys_cols] = np.roll(total, odd[0])

    # rows 0 to 2 give the other core parity columns, then the extension rows
    for row in range(num_rows):
        if row == 3:
            continue
        target = sys_cols + 1 + row if row < 3 else sys_cols + row
        cols, shifts, _ = rows[row]
        acc = np.zeros(zc, dtype=np.uint8)
        for col, s in zip(cols, shifts):
            if col == target:
                assert s == 0
            else:
                assert col < target
                acc ^= _shift(cw[col], s)
        cw[target] = acc

    assert not syndrome(cw.reshape(-1), bg2, zc).any()
    return cw


def syndrome(bits, bg2, zc):
    """Parity of every row and lane for a flat codeword bit vector."""
    rows = tables.lifted_rows(bg2, zc)
    bits = np.asarray(bits, dtype=np.uint8)
    return np.array([np.bitwise_xor.reduce(bits[gather], axis=0) for _, _, gather in rows])


@dataclasses.dataclass
class DecodeResult:
    iterations: int
    syn_ok: int
    crc_ok: int
    no_data: int
    hard: np.ndarray  # K systematic hard bits, natural order
    filler_min: int = POST_MAX  # lowest filler posterior at the end of any iteration
    filler_signs: np.ndarray = None  # hard decisions of positions K' to K - 1, which the CRC and output take as 0


def active_rows(bg2, has_data):
    num_rows, _, sys_cols = tables.graph_dims(bg2)
    # parity column of row r is codeword column sys_cols + r, buffer column sys_cols + r - 2
    return [r for r in range(num_rows) if r < 4 or (has_data >> (sys_cols + r - 2)) & 1]


def load_posterior(soft, bg2, zc, kp, k, ncb):
    """Posterior at load from the circular buffer (positions 0 to Ncb - 1)."""
    _, num_cols, _ = tables.graph_dims(bg2)
    post = np.zeros(num_cols * zc, dtype=np.int32)
    n = (num_cols - 2) * zc
    values = np.zeros(n, dtype=np.int32)
    values[:ncb] = np.asarray(soft[:ncb], dtype=np.int32)
    post[2 * zc :] = values
    no_data = not values.any()
    post[kp:k] = FILLER_VALUE
    return post, no_data


def crc_passes(hard, crc_sel):
    if crc_sel not in crc.CRC_SEL_NAMES:
        return False
    return crc.remainder(hard, crc.CRC_SEL_NAMES[crc_sel]) == 0


def decode(soft, has_data, bg2, zc, kp, k, ncb, max_iter, et_mode, offset, crc_sel, filler_zero=True, observe=None):
    """Layered offset min-sum decode of one block, bit-exact.

    filler_zero False takes the filler decisions from their posterior signs in the CRC checks
    and the hard bits, against the specification, for searching stimulus that tells the two
    apart. observe, when given, is called with the posteriors at the end of every iteration.
    """
    rows = tables.lifted_rows(bg2, zc)
    active = active_rows(bg2, has_data)
    post, no_data = load_posterior(soft, bg2, zc, kp, k, ncb)
    msgs = {r: np.zeros(rows[r][2].shape, dtype=np.int32) for r in active}

    iterations = 0
    converged = False
    filler_min = POST_MAX
    for _ in range(max_iter):
        iterations += 1
        parity_ok = True
        changed = False
        for r in active:
            gather = rows[r][2]
            read = post[gather]
            q = read - msgs[r]
            sign = q < 0
            mag = np.minimum(np.abs(q), MAG_MAX)

            first = np.argmin(mag, axis=0)
            lanes = np.arange(zc)
            min1 = mag[first, lanes]
            masked = mag.copy()
            masked[first, lanes] = MAG_MAX + 1
            min2 = masked.min(axis=0)
            total_sign = np.bitwise_xor.reduce(sign, axis=0)

            m = np.broadcast_to(min1, mag.shape).copy()
            m[first, lanes] = min2
            r_mag = np.maximum(m - offset, 0)
            r_new = np.where(sign ^ total_sign, -r_mag, r_mag)

            new = np.clip(q + r_new, -POST_MAX, POST_MAX)
            msgs[r] = r_new
            post[gather] = new

            if np.bitwise_xor.reduce(read < 0, axis=0).any():
                parity_ok = False
            if ((new < 0) != (read < 0)).any():
                changed = True

        converged = parity_ok and not changed
        if observe is not None:
            observe(post.copy())
        if k > kp:
            filler_min = min(filler_min, int(post[kp:k].min()))
        hard = (post[:k] < 0).astype(np.uint8)
        if filler_zero:
            hard[kp:k] = 0
        if et_mode == 1 and converged:
            break
        if et_mode == 2 and crc_passes(hard, crc_sel) and (hard.any() or converged) and not no_data:
            break

    hard = (post[:k] < 0).astype(np.uint8)
    filler_signs = hard[kp:k].copy()
    if filler_zero:
        hard[kp:k] = 0
    if converged:
        syn_ok = True
    else:
        final = (post < 0).astype(np.uint8)
        syn_ok = not any(np.bitwise_xor.reduce(final[rows[r][2]], axis=0).any() for r in active)
    crc_ok = crc_passes(hard, crc_sel) and (hard.any() or converged)
    if no_data:
        syn_ok = crc_ok = False
    return DecodeResult(iterations, int(syn_ok), int(crc_ok), int(no_data), hard, filler_min, filler_signs)
