import dataclasses

import numpy as np

from . import crc, polar, scl, seg

# STATUS CODES
ST_OK = seg.ST_OK
ST_DESC_ERR = seg.ST_DESC_ERR
ST_BAD_ALIGN = seg.ST_BAD_ALIGN
ST_ABORTED = seg.ST_ABORTED
ST_OUTPUT_ERR = seg.ST_OUTPUT_ERR
ST_UCI_SMALL_A = 0x30
ST_UCI_BAD_A = 0x31
ST_UCI_BAD_E = 0x32
ST_UCI_K_GT_E = 0x33
ST_UCI_LLR_ERR = 0x34
ST_UCI_DTX = 0x35
ST_UCI_CRC_FAIL = 0x36

A_MIN = 12
A_MAX = 1706
CRC11_A_MIN = 20
SEG_A_MIN = 1013
SEG_A_MIN_E = 360
SEG_E_MIN = 1088
E_MAX = 8192
WM_LIMIT = 192
N_PC = 3
LOG_N_MIN = 5
LOG_N_MAX = 10
ALIGN = 16
DTX_THRESHOLD_MAX = 127

# Input scale of the LLR bytes, LSBs per natural LLR unit
LLR_SCALE = 4


@dataclasses.dataclass(frozen=True)
class Code:
    """Code parameters of a job, the same for both segments."""

    a: int
    e_uci: int
    c: int
    a_prime: int
    filler: int  # leading zero bit of segment 0
    k: int  # bits per segment: payload with the filler bit, then the CRC
    crc_name: str
    l: int  # CRC length
    n_pc: int
    n_pc_wm: int
    e_r: int
    log_n: int
    rm: int
    t: int

    @property
    def n(self):
        return 1 << self.log_n

    @property
    def crc11(self):
        return int(self.crc_name == "11")

    @property
    def pc(self):
        return int(self.n_pc > 0)

    def payload_bits(self, r):
        """Payload bits of segment r without its filler bit."""
        return self.a_prime // self.c - (self.filler if r == 0 else 0)


def segments(a, e_uci):
    return 2 if a >= SEG_A_MIN or (a >= SEG_A_MIN_E and e_uci >= SEG_E_MIN) else 1


def ceil_log2(value):
    return (value - 1).bit_length()


def code_length(k, e_r):
    """log2 N of section 5.3.1 with n_max 10, n_min 5 and R_min 1/8."""
    m = ceil_log2(e_r)
    if 8 * e_r <= 9 * (1 << (m - 1)) and 16 * k < 9 * e_r:
        n1 = m - 1
    else:
        n1 = m
    n2 = ceil_log2(8 * k)
    return max(min(n1, n2, LOG_N_MAX), LOG_N_MIN)


def rate_matching_mode(k, e_r, n):
    if e_r >= n:
        return polar.RM_REPEAT
    if 16 * k <= 7 * e_r:
        return polar.RM_PUNCTURE
    return polar.RM_SHORTEN


def code_of(a, e_uci):
    """Parameters of an accepted job (A in range, E_r large enough)."""
    c = segments(a, e_uci)
    a_prime = -(-a // c) * c
    crc_name = "6" if a < CRC11_A_MIN else "11"
    length = crc.length(crc_name)
    k = a_prime // c + length
    e_r = e_uci // c
    n_pc = N_PC if a < CRC11_A_MIN else 0
    n_pc_wm = int(n_pc > 0 and e_r - k + 3 > WM_LIMIT)
    log_n = code_length(k, e_r)
    return Code(
        a=a,
        e_uci=e_uci,
        c=c,
        a_prime=a_prime,
        filler=a_prime - a,
        k=k,
        crc_name=crc_name,
        l=length,
        n_pc=n_pc,
        n_pc_wm=n_pc_wm,
        e_r=e_r,
        log_n=log_n,
        rm=rate_matching_mode(k, e_r, 1 << log_n),
        t=polar.triangle_size(e_r),
    )


def validate(a, e_uci, llr_addr=0, payload_addr=0, desc_err=False):
    """Status of a descriptor in precedence order, and the code when accepted."""
    if desc_err:
        return ST_DESC_ERR, None
    if a < A_MIN:
        return ST_UCI_SMALL_A, None
    if a > A_MAX:
        return ST_UCI_BAD_A, None
    c = segments(a, e_uci)
    if e_uci == 0 or e_uci // c > E_MAX:
        return ST_UCI_BAD_E, None
    k = -(-a // c) + crc.length("6" if a < CRC11_A_MIN else "11")
    n_pc = N_PC if a < CRC11_A_MIN else 0
    if k + n_pc > e_uci // c:
        return ST_UCI_K_GT_E, None
    if llr_addr % ALIGN or payload_addr % ALIGN:
        return ST_BAD_ALIGN, None
    return ST_OK, code_of(a, e_uci)


# TRANSMITTER


def segment_bits(a_bits, code):
    """K bits of every segment: filler, payload, CRC."""
    padded = np.concatenate([np.zeros(code.filler, dtype=np.uint8), np.asarray(a_bits, dtype=np.uint8)])
    size = code.a_prime // code.c
    return [crc.attach(padded[r * size : (r + 1) * size], code.crc_name) for r in range(code.c)]


def encode_job(a_bits, code):
    """Rate-matched bits of the job, segment 1 directly after segment 0."""
    kinds = polar.construct(code)
    return np.concatenate([polar.rate_match(polar.encode(c, code, kinds), code) for c in segment_bits(a_bits, code)])


def channel_bytes(bits, snr_db, rng, scale=LLR_SCALE):
    """BPSK over AWGN at Es/N0 snr_db, LLRs scaled to signed bytes (-128 kept)."""
    sigma2 = 1.0 / (2.0 * 10 ** (snr_db / 10))
    received = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64) + rng.normal(0.0, np.sqrt(sigma2), len(bits))
    llr = 2.0 * received / sigma2
    return np.round(np.clip(scale * llr, -128, 127)).astype(np.int64), llr


def noise_bytes(e, rng, sigma):
    return np.round(np.clip(rng.normal(0.0, sigma, e), -128, 127)).astype(np.int64)


# RECEIVER


@dataclasses.dataclass
class Block:
    recovery: polar.Recovery
    dtx: bool
    result: object = None  # scl.Result of a decoded block

    @property
    def crc_fail(self):
        return self.result is not None and not self.result.crc_ok

    @property
    def metric(self):
        return int(self.result.metric) if self.result is not None else 0


@dataclasses.dataclass
class JobResult:
    status: int
    code: Code
    blocks: list
    payload: np.ndarray  # a_0 .. a_(A-1) as far as written, zeros elsewhere
    payload_bytes: bytes
    bits_written: int
    llr_err: bool = False
    aborted: bool = False
    out_err: bool = False


def payload_of(blocks, code, written):
    """Payload bits of the first `written` segments, DTX segments as zero."""
    bits = []
    for r in range(written):
        block = blocks[r]
        count = code.payload_bits(r)
        if block.result is None:
            bits.append(np.zeros(count, dtype=np.uint8))
        else:
            start = code.filler if r == 0 else 0
            bits.append(block.result.bits[start : start + count])
    return np.concatenate(bits) if bits else np.zeros(0, dtype=np.uint8)


def pack(bits):
    """MSB-first bytes, unused low bits of the last byte zero."""
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


def decode_job(code, llr_bytes, dtx_threshold, end_before=None, end_reason=None, out_err=False):
    """Decode a job from its memory bytes.

    end_before: first segment not decoded, with end_reason "llr_err" or
    "abort"; out_err marks a failed payload write. An abort found the job
    whatever end_before is, so with end_before C or more every segment is
    decoded and the status is still ABORTED.
    """
    kinds = polar.construct(code)
    llr_bytes = np.asarray(llr_bytes, dtype=np.int64)
    written = code.c if end_before is None else min(end_before, code.c)
    blocks = []
    for r in range(written):
        recovery = polar.Recovery(llr_bytes[r * code.e_r : (r + 1) * code.e_r], code)
        block = Block(recovery=recovery, dtx=recovery.dtx(dtx_threshold))
        if not block.dtx:
            block.result = scl.decode(recovery.llr, kinds, code.crc_name)
        blocks.append(block)

    payload = payload_of(blocks, code, written)
    bits_written = len(payload)
    full = np.zeros(code.a, dtype=np.uint8)
    full[:bits_written] = payload
    llr_err = end_before is not None and end_before < code.c and end_reason == "llr_err"
    aborted = end_before is not None and end_reason == "abort"
    if aborted:
        status = ST_ABORTED
    elif llr_err:
        status = ST_UCI_LLR_ERR
    elif out_err:
        status = ST_OUTPUT_ERR
    elif any(block.dtx for block in blocks):
        status = ST_UCI_DTX
    elif any(block.crc_fail for block in blocks):
        status = ST_UCI_CRC_FAIL
    else:
        status = ST_OK
    return JobResult(
        status=status,
        code=code,
        blocks=blocks,
        payload=full,
        payload_bytes=pack(payload),
        bits_written=bits_written,
        llr_err=llr_err,
        aborted=aborted,
        out_err=out_err,
    )
