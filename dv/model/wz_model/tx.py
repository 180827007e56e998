import numpy as np

from . import crc, ldpc, rm, scramble, seg


def tb_with_crc(tb_bits, crc_type):
    name = {seg.CRC_24A: "24A", seg.CRC_16: "16"}.get(crc_type)
    return crc.attach(tb_bits, name) if name else np.asarray(tb_bits, dtype=np.uint8)


def code_blocks(tb_bits, crc_type, sg):
    """K bits of every block (filler as 0) from the transport block bits."""
    b_bits = tb_with_crc(tb_bits, crc_type)
    assert len(b_bits) == sg.b
    payload = sg.kp - sg.l_cb
    blocks = []
    for r in range(sg.c):
        part = b_bits[r * payload : (r + 1) * payload]
        if sg.l_cb:
            part = crc.attach(part, "24B")
        block = np.zeros(sg.k, dtype=np.uint8)
        block[: sg.kp] = part
        blocks.append(block)
    return blocks


def buffer_bits(block, bg2, zc):
    """Circular-buffer bits (codeword without the two punctured columns)."""
    return ldpc.encode(block, bg2, zc).reshape(-1)[2 * zc :]


def noisy_llrs(bits, amplitude, sigma, rng):
    clean = amplitude * (1.0 - 2.0 * np.asarray(bits, dtype=np.float64))
    noise = rng.normal(0.0, sigma, len(clean)) if sigma > 0 else 0.0
    return np.round(np.clip(clean + noise, -128, 127)).astype(np.int32)


def sigma_for(amplitude, rate, ebn0_db):
    """Noise sigma on the LLR scale for a BPSK-equivalent channel."""
    esn0 = 10 ** (ebn0_db / 10) * rate
    return amplitude / np.sqrt(2.0 * esn0)


def transmit_block(block_bits, bg2, sg, e, qm, k0=None):
    k0 = sg.k0 if k0 is None else k0
    fs, fe = sg.filler_range()
    return rm.rate_match(buffer_bits(block_bits, bg2, sg.zc), e, qm, k0, sg.ncb, fs, fe)


def scramble_bits(bits, c_init):
    return np.asarray(bits, dtype=np.uint8) ^ scramble.gold(c_init, len(bits))
