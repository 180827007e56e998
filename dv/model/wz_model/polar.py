import functools

import numpy as np

N_MAX = 1024
LLR_MAX = 127
ACC_BITS = 16

RM_REPEAT = 0
RM_PUNCTURE = 1
RM_SHORTEN = 2
RM_NAMES = {RM_REPEAT: "repeat", RM_PUNCTURE: "puncture", RM_SHORTEN: "shorten"}

BIT_FROZEN = 0
BIT_INFO = 1
BIT_PC = 2

# Sub-block interleaver pattern P(i), TS 38.212 table 5.4.1.1-1
SUBBLOCK_PATTERN = (
    0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31,
)


@functools.lru_cache(maxsize=None)
def reliability():
    """Q_0^1023 of TS 38.212 table 5.3.1.2-1, in increasing reliability."""
    # The sequence ships with the installed py3gpp package and is read from
    # there at run time, never copied into the repository.
    from py3gpp.helper import frozen_pos_table

    sequence = tuple(int(v) for v in frozen_pos_table)
    if sorted(sequence) != list(range(N_MAX)):
        raise ValueError("reliability sequence is not a permutation of 0 to 1023")
    return sequence


@functools.lru_cache(maxsize=None)
def reliability_below(n):
    """Q_0^(N-1): the sequence restricted to indices below N."""
    return np.array([q for q in reliability() if q < n], dtype=np.int64)


@functools.lru_cache(maxsize=None)
def subblock_map(n):
    """J(n) for every n: y_n = d_(J(n))."""
    index = np.arange(n, dtype=np.int64)
    part = n // 32
    return np.array(SUBBLOCK_PATTERN, dtype=np.int64)[index // part] * part + index % part


def row_weight(index):
    return 1 << bin(int(index)).count("1")


# CODE CONSTRUCTION


def frozen_by_rate_matching(n, e, rm):
    """Q_F,tmp of section 5.3.1.2 as a sorted index array."""
    j = subblock_map(n)
    if rm == RM_REPEAT:
        return np.zeros(0, dtype=np.int64)
    if rm == RM_SHORTEN:
        return np.unique(j[e:n])
    extra = -(-(12 * n - 8 * e) // 16) if 4 * e >= 3 * n else -(-(9 * n - 4 * e) // 16)
    return np.unique(np.concatenate([j[: n - e], np.arange(extra, dtype=np.int64)]))


def construct(code):
    """Kind of every bit index u_0 .. u_(N-1) (BIT_FROZEN, BIT_INFO, BIT_PC)."""
    n = code.n
    blocked = np.zeros(n, dtype=bool)
    blocked[frozen_by_rate_matching(n, code.e_r, code.rm)] = True
    order = reliability_below(n)
    allowed = order[~blocked[order]]
    chosen = allowed[len(allowed) - (code.k + code.n_pc) :]  # increasing reliability
    kinds = np.full(n, BIT_FROZEN, dtype=np.uint8)
    kinds[chosen] = BIT_INFO
    if code.n_pc:
        plain = code.n_pc - code.n_pc_wm
        kinds[chosen[:plain]] = BIT_PC
        if code.n_pc_wm:
            best = chosen[code.n_pc :]
            weights = [row_weight(i) for i in best]
            lightest = min(weights)
            # ties go to the most reliable, which comes last
            pick = max(p for p, w in enumerate(weights) if w == lightest)
            kinds[best[pick]] = BIT_PC
    return kinds


# ENCODER


def polar_transform(u):
    """x = u G_N with G_N the n-th Kronecker power of [[1, 0], [1, 1]]."""
    x = np.array(u, dtype=np.uint8)
    n = len(x)
    step = 1
    while step < n:
        view = x.reshape(-1, 2, step)
        view[:, 0, :] ^= view[:, 1, :]
        step *= 2
    return x


def place_bits(c, kinds):
    """u from the K bits c, with the parity-check bits of section 5.3.1.2."""
    u = np.zeros(len(kinds), dtype=np.uint8)
    info = np.flatnonzero(kinds == BIT_INFO)
    if not (kinds == BIT_PC).any():
        u[info] = c
        return u
    register = [0] * 5
    k = 0
    for i, kind in enumerate(kinds.tolist()):
        register = register[1:] + register[:1]
        if kind == BIT_PC:
            u[i] = register[0]
        elif kind == BIT_INFO:
            u[i] = c[k]
            k += 1
            register[0] ^= int(u[i])
    return u


def encode(c, code, kinds=None):
    """Polar codeword d_0 .. d_(N-1) of one segment."""
    kinds = construct(code) if kinds is None else kinds
    return polar_transform(place_bits(np.asarray(c, dtype=np.uint8), kinds))


# RATE MATCHING


def triangle_size(e):
    t = 0
    while t * (t + 1) // 2 < e:
        t += 1
    return t


@functools.lru_cache(maxsize=None)
def triangle_order(e):
    """Index into e of every f_k (section 5.4.1.3 with I_BIL = 1)."""
    t = triangle_size(e)
    rows = np.arange(t, dtype=np.int64)
    row_start = rows * t - rows * (rows - 1) // 2
    out = []
    for column in range(t):
        k = row_start[: t - column] + column
        out.append(k[k < e])
    return np.concatenate(out) if out else np.zeros(0, dtype=np.int64)


def selection_map(n, e, rm):
    """Index into y of every e_k (section 5.4.1.2)."""
    k = np.arange(e, dtype=np.int64)
    if rm == RM_REPEAT:
        return k % n
    if rm == RM_PUNCTURE:
        return k + n - e
    return k


@functools.lru_cache(maxsize=None)
def _positions(n, e, rm):
    positions = subblock_map(n)[selection_map(n, e, rm)][triangle_order(e)]
    positions.setflags(write=False)
    return positions


def positions(code):
    """Natural position d_i of every rate-matched bit f_k."""
    return _positions(code.n, code.e_r, code.rm)


def rate_match(d, code):
    return np.asarray(d, dtype=np.uint8)[positions(code)]


# RATE RECOVERY


class Recovery:
    """Rate recovery of one block from its memory bytes.

    acc: full-width sum per natural position, written: position received at
    least once, llr: decoder input saturated once with the unwritten default,
    mag_sum: sum of |LLR| over the block after the clamp.
    """

    def __init__(self, memory_bytes, code):
        raw = np.asarray(memory_bytes, dtype=np.int64)
        raw = np.where(raw > 127, raw - 256, raw)
        if len(raw) != code.e_r:
            raise ValueError(f"{len(raw)} LLRs for E_r {code.e_r}")
        self.clamped = np.maximum(raw, -LLR_MAX)
        where = positions(code)
        self.acc = np.bincount(where, weights=self.clamped, minlength=code.n).astype(np.int64)
        count = np.bincount(where, minlength=code.n)
        self.written = count > 0
        limit = 1 << (ACC_BITS - 1)
        if np.abs(self.acc).max(initial=0) >= limit:
            raise OverflowError("accumulation exceeds the 16-bit range")
        default = LLR_MAX if code.rm == RM_SHORTEN else 0
        self.llr = np.where(self.written, np.clip(self.acc, -LLR_MAX, LLR_MAX), default).astype(np.int64)
        self.mag_sum = int(np.abs(self.clamped).sum())
        self.repetitions = int(count.max(initial=0))

    def dtx(self, threshold):
        return self.mag_sum == 0 or self.mag_sum < threshold * len(self.clamped)
