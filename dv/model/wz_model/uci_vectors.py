import argparse

import numpy as np

from . import polar, scl, uci, vecio

UNITS = ("params", "cons", "src", "dec")

# (A, E_UCI) of the directed codes, covering every mode, N 32 to 1024, the
# segmentation and filler edges and the parity-check variants
CODES = (
    (12, 21),  # K + n_PC = E_r, N 32, shortening
    (12, 24),
    (12, 34),  # N 32, repetition
    (12, 256),  # n_PC^wm
    (16, 40),
    (16, 100),  # puncturing, E_r >= 3N/4
    (19, 3000),
    (19, 8192),  # 32 repetitions
    (20, 31),
    (20, 80),  # puncturing, E_r < 3N/4
    (20, 100),
    (20, 140),  # n1 = ceil(log2 E_r) - 1
    (20, 1024),
    (64, 180),
    (64, 200),
    (64, 2048),
    (100, 400),  # N 512, puncturing
    (200, 700),  # N 1024, puncturing below 3N/4
    (359, 700),
    (359, 1087),
    (360, 1087),  # one segment below E_UCI 1088
    (360, 1088),  # two segments
    (361, 1100),  # filler bit
    (400, 1000),
    (400, 4096),
    (1013, 1500),
    (1013, 2200),
    (1706, 1750),
    (1706, 16384),
)

# Descriptors at or past a validation rule, with their addresses
EDGES = (
    (11, 1000, 0, 0),
    (0, 1000, 0, 0),
    (1707, 20000, 0, 0),
    (2047, 0, 0, 0),
    (20, 0, 0, 0),
    (20, 8193, 0, 0),
    (1013, 16386, 0, 0),
    (1013, 16385, 0, 0),
    (400, 16386, 0, 0),
    (12, 20, 0, 0),
    (20, 30, 0, 0),
    (1013, 1036, 0, 0),
    (1013, 1035, 0, 0),
    (20, 1024, 0x1008, 0),
    (20, 1024, 0, 0x2001),
    (11, 0, 0x3, 0x5),
    (20, 30, 0x4, 0),
)


def code(a, e_uci):
    status, result = uci.validate(a, e_uci)
    if status != uci.ST_OK:
        raise ValueError(f"A {a} E_UCI {e_uci}: status {status:#x}")
    return result


def code_fields(c):
    """Fields of wz_pol_code_t in declaration order."""
    return (c.log_n, c.k, c.crc11, c.pc, c.n_pc_wm, c.rm, c.e_r, c.t)


def param_fields(c):
    return (c.c, c.a_prime, c.filler, c.k, c.l, c.n_pc, c.n_pc_wm, c.e_r, c.log_n, c.rm, c.t)


def kinds_lines(kinds):
    """32 bit kinds per line, 2 bits each, index 0 in bits [1:0]."""
    out = []
    for word in range(len(kinds) // 32):
        value = 0
        for j, kind in enumerate(kinds[32 * word : 32 * word + 32].tolist()):
            value |= kind << (2 * j)
        out.append(f"{value:016x}\n")
    return out


def llr_word_lines(llr):
    return [vecio.lanes_hex(llr[i : i + 16], lanes=16) + "\n" for i in range(0, len(llr), 16)]


def bit_word_lines(bits):
    return [vecio.bits_hex(bits[i : i + 32], width=32) + "\n" for i in range(0, len(bits), 32)]


def eb_snr(c, ebn0_db):
    """Es/N0 of a segment for an Eb/N0 over its K bits."""
    return ebn0_db + 10 * np.log10(c.k / c.e_r)


# STIMULUS


def block_bytes(c, r, kind, rng, value=None):
    """Memory bytes of segment r of a random payload, and the payload."""
    a_bits = rng.integers(0, 2, c.a).astype(np.uint8)
    coded = uci.encode_job(a_bits, c)[r * c.e_r : (r + 1) * c.e_r]
    if kind == "clean":
        data = np.where(coded == 0, 64, -64)
    elif kind == "snr":
        data, _ = uci.channel_bytes(coded, eb_snr(c, value), rng)
    elif kind == "zero":
        data = np.zeros(c.e_r, dtype=np.int64)
    elif kind == "noise":
        data = uci.noise_bytes(c.e_r, rng, value)
    elif kind == "saturate":
        # large values of both signs, -128 among them, so sums pass 127 either way
        data = rng.choice([-1, 1], c.e_r) * rng.integers(90, 129, c.e_r)
        data = np.where(rng.random(c.e_r) < 0.7, np.where(coded == 0, 1, -1) * np.abs(data), data)
        data = np.clip(data, -128, 127)
    elif kind == "uniform":
        data = rng.integers(-128, 128, c.e_r)
    else:
        raise ValueError(kind)
    return np.asarray(data, dtype=np.int64), a_bits


def sequence_order_case(rng):
    """The repetition example of the review: y_38 of A 20, E_UCI 1024 gets
    -100, +100, +100, 0 in sequence order and in another order in memory."""
    c = code(20, 1024)
    data, _ = block_bytes(c, 0, "saturate", rng)
    order = polar.triangle_order(c.e_r)
    where = {int(e): k for k, e in enumerate(order.tolist())}
    for e_index, value in zip((38, 294, 550, 806), (-100, 100, 100, 0)):
        data[where[e_index]] = value
    return c, data


# WRITERS


def write_params(out):
    with vecio.open_out(out, "params.txt") as handle:
        handle.write("# case a e_uci llr_addr payload_addr status c a_prime filler k l n_pc n_pc_wm e_r log_n rm t\n")
        rows = [(a, e, 0x1000, 0x2000) for a, e in CODES] + list(EDGES)
        for index, (a, e, llr_addr, payload_addr) in enumerate(rows):
            status, c = uci.validate(a, e, llr_addr, payload_addr)
            fields = param_fields(c) if c else (uci.segments(a, e),) + (0,) * 10
            handle.write(
                f"{index} {a} {e} {llr_addr:x} {payload_addr:x} {status:02x} " + " ".join(map(str, fields)) + "\n"
            )
    return len(rows)


def write_cons(out, rng, extra):
    codes = list(CODES) + random_codes(rng, extra)
    with vecio.open_out(out, "cons_cases.txt") as cases, vecio.open_out(out, "cons_kinds.txt") as kinds_file:
        cases.write("# case a e_uci c a_prime filler k l n_pc n_pc_wm e_r log_n rm t\n")
        for index, (a, e) in enumerate(codes):
            c = code(a, e)
            cases.write(f"{index} {a} {e} " + " ".join(map(str, param_fields(c))) + "\n")
            kinds_file.writelines(kinds_lines(polar.construct(c)))
    return len(codes)


def random_codes(rng, count):
    out = []
    while len(out) < count:
        a = int(rng.integers(uci.A_MIN, uci.A_MAX + 1))
        e = int(rng.integers(1, 2 * uci.E_MAX + 1)) if rng.random() < 0.5 else int(rng.integers(1, 3 * a + 200))
        if uci.validate(a, e)[0] == uci.ST_OK:
            out.append((a, e))
    return out


def src_cases(rng, extra):
    cases = []
    for a, e in CODES:
        c = code(a, e)
        kind = "saturate" if c.rm == polar.RM_REPEAT else "uniform"
        data, _ = block_bytes(c, c.c - 1, kind, rng)
        cases.append((f"{a} {e} {kind}", c, data, int(rng.integers(0, 128))))
    c, data = sequence_order_case(rng)
    cases.append(("20 1024 sequence order", c, data, 0))
    c = code(19, 8192)
    data, _ = block_bytes(c, 0, "saturate", rng)
    cases.append(("19 8192 saturate, threshold 0", c, data, 0))
    for a, e in ((20, 1024), (20, 80)):
        c = code(a, e)
        cases.append((f"{a} {e} zero", c, np.zeros(c.e_r, dtype=np.int64), 0))
    c = code(64, 2048)
    data, _ = block_bytes(c, 0, "snr", rng, 0.0)
    mag_per_llr = int(np.abs(np.maximum(data, -127)).sum()) // c.e_r
    # thresholds on both sides of the block's mean magnitude
    cases.append(("64 2048 threshold below", c, data, mag_per_llr))
    cases.append(("64 2048 threshold above", c, data, mag_per_llr + 1))
    for a, e in random_codes(rng, extra):
        c = code(a, e)
        kind = str(rng.choice(["saturate", "uniform", "snr"]))
        data, _ = block_bytes(c, int(rng.integers(c.c)), kind, rng, float(rng.uniform(-1, 4)))
        cases.append((f"{a} {e} {kind}", c, data, int(rng.integers(0, 128))))
    return cases


def write_src(out, rng, extra):
    cases = src_cases(rng, extra)
    with vecio.open_out(out, "src_cases.txt") as case_file, vecio.open_out(
        out, "src_llr.txt"
    ) as llr_file, vecio.open_out(out, "src_exp.txt") as exp_file:
        case_file.write("# case log_n k crc11 pc pc_wm rm e t dtx_thresh mag_sum dtx\n")
        for index, (label, c, data, threshold) in enumerate(cases):
            recovery = polar.Recovery(data & 0xFF, c)
            dtx = int(recovery.dtx(threshold))
            case_file.write(f"# {index}: A E_UCI {label}\n")
            case_file.write(
                f"{index} " + " ".join(map(str, code_fields(c))) + f" {threshold} {recovery.mag_sum} {dtx}\n"
            )
            llr_file.writelines(f"{v & 0xFF:02x}\n" for v in data.tolist())
            exp_file.writelines(
                f"{acc & 0xFFFF:04x} {int(w)} {llr & 0xFF:02x}\n"
                for acc, w, llr in zip(recovery.acc.tolist(), recovery.written.tolist(), recovery.llr.tolist())
            )
    return len(cases)


def dec_cases(rng, extra):
    cases = []
    for a, e in CODES:
        c = code(a, e)
        cases.append((c, "clean", None))
        for ebn0 in (-1.0, 1.0, 3.0):
            cases.append((c, "snr", ebn0))
    for a, e in ((12, 256), (16, 100), (20, 1024), (64, 2048), (400, 4096)):
        c = code(a, e)
        cases += [(c, "snr", -3.0), (c, "snr", -3.0), (c, "zero", None), (c, "noise", 20.0), (c, "noise", 3.0)]
    for a, e in ((19, 8192), (20, 1024), (1706, 16384)):
        cases.append((code(a, e), "saturate", None))
    # uniform bytes twice repeated saturate path metrics at 4095
    cases.append((code(64, 2048), "uniform", None))
    for a, e in ((16, 40), (20, 80), (64, 200), (400, 1000)):
        cases.append((code(a, e), "tie", None))
    for a, e in random_codes(rng, extra):
        cases.append((code(a, e), "snr", float(rng.uniform(-2.0, 4.0))))
    return cases


def decoder_input(c, kind, value, rng, r):
    if kind == "tie":
        # decoder input of magnitude 1 with a sixth of the signs wrong, so that
        # the eighth and ninth candidates often have equal metrics
        a_bits = rng.integers(0, 2, c.a).astype(np.uint8)
        d = polar.encode(uci.segment_bits(a_bits, c)[r], c)
        flip = rng.random(c.n) < 1 / 6
        return np.where((d ^ flip) == 0, 1, -1).astype(np.int64), f"tie, {int(flip.sum())} of {c.n} signs wrong"
    data, _ = block_bytes(c, r, kind, rng, value)
    label = kind if value is None else f"{kind} {value:g}"
    return polar.Recovery(data & 0xFF, c).llr, label


def write_dec(out, rng, extra, list_size=scl.LIST_SIZE):
    cases = dec_cases(rng, extra)
    tie_blocks = saturated_blocks = 0
    with vecio.open_out(out, "dec_cases.txt") as case_file, vecio.open_out(
        out, "dec_llr.txt"
    ) as llr_file, vecio.open_out(out, "dec_kinds.txt") as kinds_file, vecio.open_out(
        out, "dec_exp.txt"
    ) as exp_file:
        case_file.write("# case log_n k crc11 pc pc_wm rm e t crc_ok metric path boundary_ties\n")
        for index, (c, kind, value) in enumerate(cases):
            r = index % c.c
            llr, label = decoder_input(c, kind, value, rng, r)
            kinds = polar.construct(c)
            result = scl.decode(llr, kinds, c.crc_name, list_size)
            tie_blocks += result.boundary_ties > 0
            saturated_blocks += result.saturated_leaves > 0
            case_file.write(
                f"# {index}: A {c.a} E_UCI {c.e_uci} segment {r}, {label}, "
                f"{result.saturated_leaves} leaves with a saturated metric\n"
            )
            case_file.write(
                f"{index} "
                + " ".join(map(str, code_fields(c)))
                + f" {int(result.crc_ok)} {result.metric} {result.path} {result.boundary_ties}\n"
            )
            llr_file.writelines(llr_word_lines(llr))
            kinds_file.writelines(kinds_lines(kinds))
            exp_file.writelines(bit_word_lines(result.bits))
    return len(cases), tie_blocks, saturated_blocks


def main():
    parser = argparse.ArgumentParser(description="Unit vectors of the polar UCI path")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--cases", type=int, default=20, help="random cases per unit beside the directed ones")
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--list-size", type=int, default=scl.LIST_SIZE, help="paths of the decoder vectors")
    args = parser.parse_args()
    units = args.units.split(",")
    for unit in units:
        if unit not in UNITS:
            parser.error(f"unknown unit {unit}")
    for unit in UNITS:
        # every unit draws from its own stream, so a subset gives the same files
        unit_rng = np.random.default_rng([args.seed, UNITS.index(unit)])
        if unit not in units:
            continue
        if unit == "params":
            print(f"params: {write_params(args.out)} cases")
        elif unit == "cons":
            print(f"cons: {write_cons(args.out, unit_rng, args.cases)} cases")
        elif unit == "src":
            print(f"src: {write_src(args.out, unit_rng, args.cases)} cases")
        else:
            count, ties, saturated = write_dec(args.out, unit_rng, args.cases, args.list_size)
            print(
                f"dec: {count} cases, {ties} with a tie at the survivor boundary, "
                f"{saturated} with a saturated metric"
            )


if __name__ == "__main__":
    main()
