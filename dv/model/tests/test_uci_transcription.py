"""Checks of the UCI model against a transcription of TS 38.212 written here.

The transcription follows the pseudo-code of sections 5.2.1, 5.3.1, 5.3.1.2,
5.4.1.1 to 5.4.1.3 and 6.3.2.2 to 6.3.2.4 with plain Python lists and loops
and shares no code with the model. Only the reliability sequence is read from
py3gpp, as the model reads it, and its restriction to N = 32 is checked
against the table typed below.
"""

import math
import os
import sys

import numpy as np
from py3gpp.helper import frozen_pos_table

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from wz_model import polar, scl, uci  # noqa: E402

# Table 5.3.1.2-1 restricted to N = 32, in increasing reliability
Q_32 = [0, 1, 2, 4, 8, 16, 3, 5, 9, 6, 17, 10, 18, 12, 20, 24, 7, 11, 19, 13, 14, 21, 26, 25, 22, 28, 15, 23, 27, 29,
        30, 31]

# Table 5.4.1.1-1
P = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19, 12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30,
     31]

CRC_POLY = {6: [1, 1, 0, 0, 0, 0, 1], 11: [1, 1, 1, 0, 0, 0, 1, 0, 0, 0, 0, 1]}


# TRANSCRIPTION


def t_crc(bits, length):
    """Parity bits of section 5.1: remainder of a(D) D^L divided by g(D)."""
    poly = CRC_POLY[length]
    work = list(bits) + [0] * length
    for i in range(len(bits)):
        if work[i]:
            for j in range(length + 1):
                work[i + j] ^= poly[j]
    return work[len(bits) :]


def t_params(a, e_uci):
    """Sections 6.3.2.2 to 6.3.2.4 and 5.3.1 for one job."""
    if a >= 1013 or (a >= 360 and e_uci >= 1088):
        c = 2
    else:
        c = 1
    length = 6 if a <= 19 else 11
    a_prime = math.ceil(a / c) * c
    k = a_prime // c + length
    e = math.floor(e_uci / c)
    if 12 <= a <= 19:
        n_pc = 3
        n_pc_wm = 1 if e - k + 3 > 192 else 0
    else:
        n_pc = n_pc_wm = 0
    if e <= (9 / 8) * 2 ** (math.ceil(math.log2(e)) - 1) and k / e < 9 / 16:
        n1 = math.ceil(math.log2(e)) - 1
    else:
        n1 = math.ceil(math.log2(e))
    n2 = math.ceil(math.log2(k / (1 / 8)))
    n = max(min(n1, n2, 10), 5)
    big_n = 2**n
    if e >= big_n:
        mode = "repeat"
    elif k / e <= 7 / 16:
        mode = "puncture"
    else:
        mode = "shorten"
    return dict(c=c, l=length, a_prime=a_prime, k=k, e=e, n_pc=n_pc, n_pc_wm=n_pc_wm, n=big_n, mode=mode)


def t_j(n, big_n):
    i = math.floor(32 * n / big_n)
    return P[i] * (big_n // 32) + n % (big_n // 32)


def t_construct(p):
    """Q_I, the parity-check set and u-kinds of section 5.3.1.2."""
    big_n, k, e = p["n"], p["k"], p["e"]
    q_n = [q for q in frozen_pos_table.tolist() if q < big_n]
    q_f_tmp = set()
    if e < big_n:
        if k / e <= 7 / 16:
            for n in range(big_n - e):
                q_f_tmp.add(t_j(n, big_n))
            if e >= 3 * big_n / 4:
                q_f_tmp |= set(range(math.ceil(3 * big_n / 4 - e / 2)))
            else:
                q_f_tmp |= set(range(math.ceil(9 * big_n / 16 - e / 4)))
        else:
            for n in range(e, big_n):
                q_f_tmp.add(t_j(n, big_n))
    q_i_tmp = [q for q in q_n if q not in q_f_tmp]
    q_i = q_i_tmp[len(q_i_tmp) - (k + p["n_pc"]) :]
    q_pc = set()
    if p["n_pc"]:
        q_pc |= set(q_i[: p["n_pc"] - p["n_pc_wm"]])
        if p["n_pc_wm"]:
            q_tilde = q_i[p["n_pc"] :]
            weights = [bin(q).count("1") for q in q_tilde]
            lightest = min(weights)
            candidates = [q for q, w in zip(q_tilde, weights) if w == lightest]
            q_pc.add(candidates[-1])
    kinds = []
    for i in range(big_n):
        if i in q_pc:
            kinds.append(2)
        elif i in q_i:
            kinds.append(1)
        else:
            kinds.append(0)
    return kinds


def t_encode(c_bits, p, kinds):
    big_n = p["n"]
    u = [0] * big_n
    y0 = y1 = y2 = y3 = y4 = 0
    k = 0
    for n in range(big_n):
        y0, y1, y2, y3, y4 = y1, y2, y3, y4, y0
        if kinds[n] == 2:
            u[n] = y0
        elif kinds[n] == 1:
            u[n] = c_bits[k]
            k += 1
            y0 ^= u[n]
    g = np.array([[1]], dtype=np.int64)
    for _ in range(int(math.log2(big_n))):
        g = np.kron(g, np.array([[1, 0], [1, 1]], dtype=np.int64))
    return (np.array(u) @ g % 2).tolist()


def t_rate_match(d, p):
    big_n, e = p["n"], p["e"]
    y = [d[t_j(n, big_n)] for n in range(big_n)]
    if p["mode"] == "repeat":
        e_bits = [y[k % big_n] for k in range(e)]
    elif p["mode"] == "puncture":
        e_bits = [y[k + big_n - e] for k in range(e)]
    else:
        e_bits = [y[k] for k in range(e)]
    t = 0
    while t * (t + 1) // 2 < e:
        t += 1
    v = [[None] * t for _ in range(t)]
    k = 0
    for i in range(t):
        for j in range(t - i):
            v[i][j] = e_bits[k] if k < e else None
            k += 1
    f = []
    for j in range(t):
        for i in range(t - j):
            if v[i][j] is not None:
                f.append(v[i][j])
    return f, t


def t_job(payload, p):
    """Rate-matched bits of a job: segmentation with filler, CRC, encoding."""
    kinds = t_construct(p)
    a_padded = list(payload)
    if p["a_prime"] != len(payload):
        a_padded = [0] + a_padded
    size = p["a_prime"] // p["c"]
    out = []
    for r in range(p["c"]):
        block = a_padded[r * size : (r + 1) * size]
        f, _ = t_rate_match(t_encode(block + t_crc(block, p["l"]), p, kinds), p)
        out += f
    return out


def t_recover(memory, p):
    """Receiver side of the same loops: LLR positions, full-width sums,
    saturation and the unwritten defaults."""
    big_n, e = p["n"], p["e"]
    index, _ = t_rate_match(list(range(big_n)), p)  # natural position of each f_k
    total = [0] * big_n
    written = [False] * big_n
    for k, byte in enumerate(memory):
        value = byte - 256 if byte >= 128 else byte
        value = max(value, -127)
        total[index[k]] += value
        written[index[k]] = True
    llr = []
    for i in range(big_n):
        if written[i]:
            llr.append(min(max(total[i], -127), 127))
        else:
            llr.append(127 if p["mode"] == "shorten" else 0)
    return total, written, llr


# Plain SCL decoder of the interface rules: each path keeps its u bits, and the
# LLR of the next leaf is computed again from the channel through the halves.


def t_f(a, b):
    sign = -1 if (a < 0) != (b < 0) else 1
    return sign * min(abs(a), abs(b))


def t_g(a, b, u):
    return min(max(b + (1 - 2 * u) * a, -127), 127)


def t_transform(u):
    if len(u) == 1:
        return list(u)
    h = len(u) // 2
    left = t_transform(u[:h])
    right = t_transform(u[h:])
    return [x ^ z for x, z in zip(left, right)] + right


def t_leaf_llr(y, u):
    if len(y) == 1:
        return y[0]
    h = len(y) // 2
    if len(u) < h:
        return t_leaf_llr([t_f(y[i], y[h + i]) for i in range(h)], u)
    x_left = t_transform(u[:h])
    return t_leaf_llr([t_g(y[i], y[h + i], x_left[i]) for i in range(h)], u[h:])


def t_scl(llr, kinds, crc_length):
    paths = [dict(u=[], pm=0, reg=[0, 0, 0, 0, 0], c=[])]
    offset = 0
    for i, kind in enumerate(kinds):
        for path in paths:
            path["reg"] = path["reg"][1:] + path["reg"][:1]
        if kind != 1:
            for path in paths:
                bit = path["reg"][0] if kind == 2 else 0
                leaf = t_leaf_llr(llr, path["u"])
                if bit != (1 if leaf < 0 else 0):
                    path["pm"] = min(path["pm"] + abs(leaf), 4095)
                path["u"].append(bit)
            continue
        candidates = []
        for p_index, path in enumerate(paths):
            leaf = t_leaf_llr(llr, path["u"])
            hard = 1 if leaf < 0 else 0
            for bit in (0, 1):
                metric = min(path["pm"] + (abs(leaf) if bit != hard else 0), 4095)
                candidates.append((metric, 2 * p_index + bit))
        candidates.sort()
        survivors = []
        for metric, index in candidates[:8]:
            parent = paths[index // 2]
            bit = index % 2
            reg = list(parent["reg"])
            reg[0] ^= bit
            survivors.append(dict(u=parent["u"] + [bit], pm=metric, reg=reg, c=parent["c"] + [bit]))
        best = survivors[0]["pm"]
        for path in survivors:
            path["pm"] -= best
        offset = min(offset + best, 4095)
        paths = survivors
    order = sorted(range(len(paths)), key=lambda s: (paths[s]["pm"], s))
    # a segment passes when the CRC of its payload equals its CRC bits
    passing = [s for s in order if t_crc(paths[s]["c"][:-crc_length], crc_length) == paths[s]["c"][-crc_length:]]
    if crc_length == 11:
        chosen = passing[0] if passing else order[0]
    else:
        chosen = order[0]
    best = paths[order[0]]
    return paths[chosen]["c"], chosen in passing, min(offset + best["pm"], 4095), best["u"]


def t_path_metric(llr, u):
    """Penalties of one path summed without normalization or saturation."""
    total = 0
    for i in range(len(u)):
        leaf = t_leaf_llr(llr, u[:i])
        if u[i] != (1 if leaf < 0 else 0):
            total += abs(leaf)
    return total


# TESTS


def _random_codes(rng, count):
    codes = []
    while len(codes) < count:
        a = int(rng.integers(12, 1707))
        e_uci = int(rng.integers(1, 3 * a + 300)) if rng.random() < 0.6 else int(rng.integers(1, 16385))
        if uci.validate(a, e_uci)[0] == uci.ST_OK:
            codes.append((a, e_uci))
    return codes


DIRECTED = [(12, 21), (12, 24), (12, 34), (12, 256), (16, 40), (16, 100), (19, 3000), (20, 31), (20, 80), (20, 100),
            (20, 140), (64, 180), (64, 200), (100, 400), (200, 700), (359, 700), (360, 1088), (361, 1100),
            (400, 1000), (1013, 1500), (1706, 1750), (1706, 16384), (17, 212), (17, 213)]


def test_reliability_table_restricted_to_32():
    assert [q for q in frozen_pos_table.tolist() if q < 32] == Q_32
    assert list(polar.SUBBLOCK_PATTERN) == P


def test_parameters_and_construction_match_transcription():
    """Every directed code and 150 random ones: C, K, E_r, N, mode, n_PC and
    n_PC^wm, and the kind of every index."""
    rng = np.random.default_rng(40)
    for a, e_uci in DIRECTED + _random_codes(rng, 150):
        c = uci.validate(a, e_uci)[1]
        p = t_params(a, e_uci)
        mode = polar.RM_NAMES[c.rm]
        got = dict(c=c.c, l=c.l, a_prime=c.a_prime, k=c.k, e=c.e_r, n_pc=c.n_pc, n_pc_wm=c.n_pc_wm, n=c.n, mode=mode)
        assert got == p, (a, e_uci)
        assert polar.construct(c).tolist() == t_construct(p), (a, e_uci)


def test_job_encoder_matches_transcription():
    """Segmentation with filler, CRC, parity-check bits, encoding, the three
    bit selections and the triangular interleaver, job by job."""
    rng = np.random.default_rng(41)
    for a, e_uci in DIRECTED + _random_codes(rng, 40):
        c = uci.validate(a, e_uci)[1]
        payload = rng.integers(0, 2, a).astype(np.uint8)
        expected = t_job(payload.tolist(), t_params(a, e_uci))
        assert uci.encode_job(payload, c).tolist() == expected, (a, e_uci)


def test_rate_recovery_matches_transcription():
    rng = np.random.default_rng(42)
    for a, e_uci in DIRECTED + _random_codes(rng, 30):
        c = uci.validate(a, e_uci)[1]
        memory = rng.integers(0, 256, c.e_r)
        if rng.random() < 0.5:
            memory = np.where(rng.random(c.e_r) < 0.5, 0x80, 0x7F)
        total, written, llr = t_recover(memory.tolist(), t_params(a, e_uci))
        recovery = polar.Recovery(memory, c)
        assert recovery.acc.tolist() == total and recovery.written.tolist() == written
        assert recovery.llr.tolist() == llr


def test_bit_exact_decoder_matches_plain_scl():
    """The model's stage-array decoder against the plain list decoder above
    on short codes: noisy, low-SNR, tie, noise-only and saturating inputs,
    and one N = 512 block of full-scale random signs whose metric saturates."""
    rng = np.random.default_rng(43)
    short = [(12, 21), (12, 34), (16, 40), (17, 215), (12, 256), (20, 31), (20, 80), (20, 100), (30, 70), (19, 120)]
    cases = [(a, e_uci, ("noisy", "low", "tie", "noise", "strong")) for a, e_uci in short] + [(40, 600, ("flat",))]
    compared = ties = nonzero = saturated = 0
    for a, e_uci, stimuli in cases:
        c = uci.validate(a, e_uci)[1]
        kinds = polar.construct(c)
        for kind in stimuli:
            payload = rng.integers(0, 2, a).astype(np.uint8)
            coded = uci.encode_job(payload, c)[: c.e_r]
            if kind == "noise":
                memory = uci.noise_bytes(c.e_r, rng, 4.0)
            elif kind == "tie":
                memory = np.where(coded ^ (rng.random(c.e_r) < 0.2), -1, 1)
            elif kind == "strong":
                # large values with a quarter of the signs wrong, so that g saturates
                memory = np.where(coded ^ (rng.random(c.e_r) < 0.25), -1, 1) * rng.integers(60, 129, c.e_r)
            elif kind == "flat":
                memory = rng.choice([-127, 127], c.e_r)
            else:
                ebn0 = 2.0 if kind == "noisy" else -2.0
                memory, _ = uci.channel_bytes(coded, ebn0 + 10 * np.log10(c.k / c.e_r), rng)
            llr = polar.Recovery(memory & 0xFF, c).llr
            bits, crc_ok, metric, best_u = t_scl(llr.tolist(), kinds.tolist(), c.l)
            ours = scl.decode(llr, kinds, c.crc_name)
            assert ours.bits.tolist() == bits and ours.crc_ok == crc_ok and ours.metric == metric, (a, e_uci, kind)

            # OFS + PM_0 is the rank-0 path's own metric, saturated once
            assert metric == min(t_path_metric(llr.tolist(), best_u), 4095), (a, e_uci, kind)
            compared += 1
            ties += ours.boundary_ties > 0
            nonzero += 0 < metric < 4095
            saturated += metric == 4095
    assert compared == 5 * len(short) + 1 and ties >= len(short)
    assert nonzero >= 2 * len(short) and saturated >= 1, (nonzero, saturated)
