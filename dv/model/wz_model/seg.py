import dataclasses
import struct

from . import tables

# STATUS CODES
ST_OK = 0x00
ST_DESC_ERR = 0x01
ST_BAD_BG = 0x10
ST_BAD_CRC_TYPE = 0x11
ST_BAD_TBS = 0x12
ST_BAD_ZC = 0x13
ST_BAD_SEG_ALIGN = 0x14
ST_TOO_MANY_CB = 0x15
ST_BAD_QM = 0x16
ST_BAD_LAYERS = 0x17
ST_BAD_RV = 0x18
ST_BAD_G = 0x19
ST_BAD_NCB = 0x1A
ST_BAD_ITER = 0x1B
ST_BAD_ET = 0x1C
ST_BAD_OFFSET = 0x1D
ST_BAD_ALIGN = 0x1E
ST_DUP_TAG = 0x1F
ST_ABORTED = 0x20
ST_OUTPUT_ERR = 0x21
ST_DECODE_FAIL = 0x22

CRC_24A = 0
CRC_16 = 1
CRC_NONE = 2

ET_OFF = 0
ET_SYNDROME = 1
ET_CRC = 2

CRC_SEL_24A = 0
CRC_SEL_24B = 1
CRC_SEL_16 = 2
CRC_SEL_NONE = 3

TBS_MAX = 1277992
G_MAX = (1 << 24) - 1
MAX_CB = 152
HARQ_STRIDE = 36864

RV_FACTORS = {False: (0, 17, 33, 56), True: (0, 13, 25, 43)}


@dataclasses.dataclass
class Descriptor:
    tag: int = 0
    crc_type: int = CRC_24A
    bg2: int = 0
    lbrm: int = 0
    combine: int = 0
    rv: int = 0
    qm: int = 2
    layers: int = 1
    descr_off: int = 0
    zc: int = 384
    max_iter: int = 8
    et_mode: int = ET_OFF
    offset: int = 0
    tbs: int = 0
    g: int = 0
    nref: int = 0
    c_init: int = 0
    harq_id: int = 0
    harq_base: int = 0
    out_addr: int = 0
    rpt_addr: int = 0
    cookie: int = 0

    def pack(self):
        word0 = (
            (self.tag & 0xFFFF)
            | (self.crc_type & 3) << 16
            | (self.bg2 & 1) << 18
            | (self.lbrm & 1) << 19
            | (self.combine & 1) << 20
            | (self.rv & 3) << 21
            | (self.qm & 0xF) << 24
            | (self.layers & 7) << 28
            | (self.descr_off & 1) << 31
        )
        word1 = (
            (self.zc & 0x1FF)
            | (self.max_iter & 0x3F) << 16
            | (self.et_mode & 3) << 22
            | (self.offset & 0x1F) << 24
        )
        mask48 = (1 << 48) - 1
        return struct.pack(
            "<8I4Q",
            word0,
            word1,
            self.tbs & 0xFFFFFFFF,
            self.g & 0xFFFFFFFF,
            self.nref & 0xFFFFFFFF,
            self.c_init & 0x7FFFFFFF,
            self.harq_id & 0xFFFF,
            0,
            self.harq_base & mask48,
            self.out_addr & mask48,
            self.rpt_addr & mask48,
            self.cookie & ((1 << 64) - 1),
        )


@dataclasses.dataclass
class Segmentation:
    b: int
    c: int
    l_tb: int
    l_cb: int
    kp: int
    k: int
    kb: int
    zc: int
    ils: int
    f: int
    n: int
    ncb: int
    k0: int
    e: list  # E_r per block
    cb_crc_sel: int = 3

    def filler_range(self):
        """Circular-buffer positions of the filler bits, end exclusive."""
        return self.kp - 2 * self.zc, self.k - 2 * self.zc


def tb_crc_length(crc_type):
    return {CRC_24A: 24, CRC_16: 16}.get(crc_type, 0)


def kcb(bg2):
    return 3840 if bg2 else 8448


def code_block_geometry(tbs, crc_type, bg2):
    """B, C, L_CB, K', K_b and Zc of a transport block (None when no Zc fits)."""
    l_tb = tb_crc_length(crc_type)
    b = tbs + l_tb
    k_cb = kcb(bg2)
    if b <= k_cb:
        c, l_cb, kp = 1, 0, b
    else:
        l_cb = 24
        c = -(-b // (k_cb - 24))
        # K' is taken as the ceiling when B + 24 C is not divisible by C
        # because BAD_ZC is judged before BAD_SEG_ALIGN.
        kp = -(-(b + 24 * c) // c)
    if not bg2:
        kb = 22
    elif b > 640:
        kb = 10
    elif b > 560:
        kb = 9
    elif b > 192:
        kb = 8
    else:
        kb = 6
    fits = [z for z in tables.LIFTING_SIZES if kb * z >= kp]
    zc = fits[0] if fits else None
    return b, c, l_tb, l_cb, kp, kb, zc


def block_sizes(g, qm, layers, c):
    unit = qm * layers
    g_prime = g // unit
    low = c - g_prime % c
    return [unit * (g_prime // c) if r < low else unit * -(-g_prime // c) for r in range(c)]


def k0_of(bg2, rv, ncb, n, zc):
    return (RV_FACTORS[bool(bg2)][rv] * ncb // n) * zc


def validate(desc, lanes=tables.MAX_LANES, tags_in_table=()):
    """Return (status, Segmentation or None, C for the completion record)."""
    bg2 = bool(desc.bg2)

    if desc.crc_type == 3:
        return ST_BAD_CRC_TYPE, None, 0
    if desc.crc_type == CRC_24A and desc.tbs <= 3824:
        return ST_BAD_CRC_TYPE, None, 0
    if desc.crc_type == CRC_16 and desc.tbs > 3824:
        return ST_BAD_CRC_TYPE, None, 0

    if desc.tbs == 0 or desc.tbs % 8 or desc.tbs > TBS_MAX:
        return ST_BAD_TBS, None, 0
    if desc.crc_type == CRC_NONE and desc.tbs > kcb(bg2):
        return ST_BAD_TBS, None, 0

    b, c, l_tb, l_cb, kp, kb, zc = code_block_geometry(desc.tbs, desc.crc_type, bg2)
    c_field = c & 0xFF
    if zc is None or desc.zc != zc or zc > lanes:
        return ST_BAD_ZC, None, c_field
    if c > 1 and (desc.tbs + 24) % (8 * c):
        return ST_BAD_SEG_ALIGN, None, c_field
    if c > MAX_CB:
        return ST_TOO_MANY_CB, None, c_field
    if desc.qm not in (1, 2, 4, 6, 8):
        return ST_BAD_QM, None, c_field
    if not 1 <= desc.layers <= 4:
        return ST_BAD_LAYERS, None, c_field

    unit = desc.qm * desc.layers
    if desc.g == 0 or desc.g > G_MAX or desc.g % unit or desc.g // unit < c:
        return ST_BAD_G, None, c_field

    k = (10 if bg2 else 22) * zc
    n = (50 if bg2 else 66) * zc
    ncb = min(n, desc.nref) if desc.lbrm else n
    if desc.lbrm and ncb < k:
        return ST_BAD_NCB, None, c_field
    if desc.max_iter == 0 or desc.max_iter > 32:
        return ST_BAD_ITER, None, c_field
    if desc.et_mode == 3 or (desc.et_mode == ET_CRC and desc.crc_type == CRC_NONE):
        return ST_BAD_ET, None, c_field
    if desc.offset > 15:
        return ST_BAD_OFFSET, None, c_field
    mask48 = (1 << 48) - 1
    if (desc.harq_base & mask48) % 4096 or (desc.out_addr & mask48) % 16 or (desc.rpt_addr & mask48) % 16:
        return ST_BAD_ALIGN, None, c_field
    if desc.tag in tags_in_table:
        return ST_DUP_TAG, None, c_field

    seg = Segmentation(
        b=b,
        c=c,
        l_tb=l_tb,
        l_cb=l_cb,
        kp=kp,
        k=k,
        kb=kb,
        zc=zc,
        ils=tables.set_index(zc),
        f=k - kp,
        n=n,
        ncb=ncb,
        k0=k0_of(bg2, desc.rv, ncb, n, zc),
        e=block_sizes(desc.g, desc.qm, desc.layers, c),
    )
    if c > 1:
        seg.cb_crc_sel = CRC_SEL_24B
    elif desc.crc_type == CRC_24A:
        seg.cb_crc_sel = CRC_SEL_24A
    elif desc.crc_type == CRC_16:
        seg.cb_crc_sel = CRC_SEL_16
    else:
        seg.cb_crc_sel = CRC_SEL_NONE
    return ST_OK, seg, c_field
