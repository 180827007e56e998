import dataclasses

import numpy as np

from . import crc, polar

LIST_SIZE = 8
PM_MAX = (1 << 12) - 1
LLR_MAX = polar.LLR_MAX


class FixedPoint:
    """Arithmetic of the RTL decoder: 8-bit LLRs, min-sum f, 12-bit metrics."""

    dtype = np.int64

    @staticmethod
    def f(a, b):
        sign = np.where((a < 0) ^ (b < 0), -1, 1)
        return sign * np.minimum(np.abs(a), np.abs(b))

    @staticmethod
    def g(a, b, u):
        return np.clip(b + (1 - 2 * u.astype(np.int64)) * a, -LLR_MAX, LLR_MAX)

    @staticmethod
    def penalty(llr, u):
        return np.where(u != (llr < 0), np.abs(llr), 0)

    @staticmethod
    def grow(metric, penalty):
        return np.minimum(metric + penalty, PM_MAX)

    @staticmethod
    def saturates(metric, penalty):
        return bool((metric + penalty > PM_MAX).any())


class FloatingPoint:
    """Exact LLR arithmetic: the box-plus f and the log-likelihood path metric."""

    dtype = np.float64

    @staticmethod
    def f(a, b):
        sign = np.where((a < 0) ^ (b < 0), -1.0, 1.0)
        return sign * np.minimum(np.abs(a), np.abs(b)) + np.log1p(np.exp(-np.abs(a + b))) - np.log1p(
            np.exp(-np.abs(a - b))
        )

    @staticmethod
    def g(a, b, u):
        return b + (1.0 - 2.0 * u) * a

    @staticmethod
    def penalty(llr, u):
        x = np.where(u, llr, -llr)
        return np.maximum(x, 0.0) + np.log1p(np.exp(-np.abs(x)))

    @staticmethod
    def grow(metric, penalty):
        return metric + penalty

    @staticmethod
    def saturates(metric, penalty):
        return False


class MinSum(FloatingPoint):
    """Floating-point min-sum with the approximate metric, as py3gpp's SC decoder."""

    f = staticmethod(FixedPoint.f)

    @staticmethod
    def penalty(llr, u):
        return np.where(u != (llr < 0), np.abs(llr), 0.0)


@dataclasses.dataclass
class Result:
    bits: np.ndarray  # c_0 .. c_(K-1) of the chosen path
    crc_ok: bool
    metric: object  # reported metric, min(OFS + PM_0, 4095)
    path: int  # slot of the chosen path
    metrics: np.ndarray  # final metric per slot, normalized
    offset: object  # OFS, the sum of the subtracted rank-0 metrics
    remainders: list  # CRC remainder per slot
    boundary_ties: int  # information bits where the last survivor ties the first loser
    saturated_leaves: int  # leaves at which some path's metric saturated


class _Decoder:
    def __init__(self, llr, kinds, crc_name, arithmetic, list_size):
        self.ops = arithmetic
        self.kinds = kinds.tolist()
        self.n = len(kinds)
        self.log_n = self.n.bit_length() - 1
        self.list_size = list_size
        self.crc_name = crc_name
        self.k = self.kinds.count(polar.BIT_INFO)
        self.use_pc = polar.BIT_PC in self.kinds

        self.alpha = [None] * (self.log_n + 1)
        self.alpha[self.log_n] = np.asarray(llr, dtype=arithmetic.dtype).reshape(1, self.n)
        self.left = [None] * (self.log_n + 1)
        self.beta = [None] * (self.log_n + 1)
        self.metric = np.zeros(1, dtype=arithmetic.dtype)
        self.offset = arithmetic.dtype(0)
        self.register = np.zeros((1, 5), dtype=np.uint8)
        self.bits = np.zeros((1, self.k), dtype=np.uint8)
        self.decided = 0
        self.boundary_ties = 0
        self.saturated_leaves = 0

    def run(self):
        self._node(self.log_n, 0)
        rank = self._rank(self.metric)
        remainders = [crc.remainder(row, self.crc_name) for row in self.bits]
        if self.crc_name == "11":
            passing = [slot for slot in rank.tolist() if remainders[slot] == 0]
            chosen = passing[0] if passing else int(rank[0])
        else:
            chosen = int(rank[0])
        return Result(
            bits=self.bits[chosen].copy(),
            crc_ok=remainders[chosen] == 0,
            metric=self.ops.grow(self.offset, self.metric[rank[0]]).item(),
            path=chosen,
            metrics=self.metric.copy(),
            offset=self.offset.item(),
            remainders=remainders,
            boundary_ties=self.boundary_ties,
            saturated_leaves=self.saturated_leaves,
        )

    def _node(self, stage, base):
        if stage == 0:
            self._leaf(base)
            return
        half = 1 << (stage - 1)
        upper = self.alpha[stage]
        self.alpha[stage - 1] = self.ops.f(upper[:, :half], upper[:, half:])
        self._node(stage - 1, base)
        self.left[stage] = self.beta[stage - 1]

        # a selection in the left half may have reordered the paths
        upper = self.alpha[stage]
        self.alpha[stage - 1] = self.ops.g(upper[:, :half], upper[:, half:], self.left[stage])
        self._node(stage - 1, base + half)
        right = self.beta[stage - 1]
        self.beta[stage] = np.concatenate([self.left[stage] ^ right, right], axis=1)

    def _leaf(self, index):
        llr = self.alpha[0][:, 0]
        kind = self.kinds[index]
        if self.use_pc:
            self.register = np.roll(self.register, -1, axis=1)
        if kind == polar.BIT_INFO:
            u = self._select(llr)
            if self.use_pc:
                self.register[:, 0] ^= u
        else:
            if kind == polar.BIT_PC:
                u = self.register[:, 0].copy()
            else:
                u = np.zeros(len(llr), dtype=np.uint8)
            self.metric = self._grow(self.metric, self.ops.penalty(llr, u))
        self.beta[0] = u.astype(np.uint8).reshape(-1, 1)

    def _grow(self, metric, penalty):
        self.saturated_leaves += self.ops.saturates(metric, penalty)
        return self.ops.grow(metric, penalty)

    @staticmethod
    def _rank(metrics):
        """Order by metric, ties to the smaller index."""
        return np.argsort(metrics, kind="stable")

    def _select(self, llr):
        paths = len(llr)
        zero = np.zeros(paths, dtype=np.uint8)
        one = np.ones(paths, dtype=np.uint8)
        penalty = np.empty(2 * paths, dtype=self.metric.dtype)
        penalty[0::2] = self.ops.penalty(llr, zero)
        penalty[1::2] = self.ops.penalty(llr, one)
        candidates = self._grow(np.repeat(self.metric, 2), penalty)
        rank = self._rank(candidates)
        keep = min(self.list_size, 2 * paths)
        if keep < 2 * paths and candidates[rank[keep - 1]] == candidates[rank[keep]]:
            self.boundary_ties += 1
        survivors = rank[:keep]
        parents = survivors >> 1
        u = (survivors & 1).astype(np.uint8)

        for stage in range(self.log_n + 1):
            if self.alpha[stage] is not None:
                self.alpha[stage] = self.alpha[stage][parents]
            if self.left[stage] is not None:
                self.left[stage] = self.left[stage][parents]
        self.register = self.register[parents]
        self.bits = self.bits[parents]
        self.bits[:, self.decided] = u
        self.decided += 1
        metric = candidates[survivors]
        self.metric = metric - metric[0]
        self.offset = self.ops.grow(self.offset, metric[0])
        return u


def decode(llr, kinds, crc_name, list_size=LIST_SIZE):
    """Bit-exact CA-SCL of the RTL on decoder input LLRs in [-127, 127]."""
    llr = np.asarray(llr, dtype=np.int64)
    if np.abs(llr).max(initial=0) > LLR_MAX:
        raise ValueError("decoder input outside [-127, 127]")
    return _Decoder(llr, np.asarray(kinds), crc_name, FixedPoint, list_size).run()


def decode_float(llr, kinds, crc_name, list_size=LIST_SIZE, arithmetic=FloatingPoint):
    """Floating-point CA-SCL with the same survivor and output rules."""
    return _Decoder(np.asarray(llr, dtype=np.float64), np.asarray(kinds), crc_name, arithmetic, list_size).run()
