import argparse
import functools
import pathlib
import time

import numpy as np

from . import ldpc, rm, seg, tables, tx, vecio

ZC_PREFERRED = (2, 3, 5, 7, 9, 11, 13, 15, 16, 36, 64, 104, 144, 208, 240, 288, 352, 384)


@functools.lru_cache(maxsize=None)
def tbs_by_zc(bg2, mode):
    """Transport block sizes grouped by the Zc segmentation gives them."""
    k_cb = seg.kcb(bg2)
    if mode == "none":
        crc_type, sizes = seg.CRC_NONE, range(8, k_cb + 1, 8)
    elif mode == "16":
        crc_type, sizes = seg.CRC_16, range(8, 3825, 8)
    elif mode == "24a":
        crc_type, sizes = seg.CRC_24A, range(3832, k_cb - 24 + 1, 8)
    else:
        crc_type, sizes = seg.CRC_24A, range(max(3832, k_cb - 16), 4 * k_cb, 8)
    table = {}
    for tbs in sizes:
        _, c, _, _, _, _, zc = seg.code_block_geometry(tbs, crc_type, bg2)
        if zc is None or (mode == "24b") != (c > 1):
            continue
        if c > 1 and (tbs + 24) % (8 * c):
            continue
        table.setdefault(zc, []).append(tbs)
    return crc_type, table


def draw_block(rng, index, want=None):
    """Segmentation of a random job whose blocks go to the engine, of the base
    graph and lifting size in want if given."""
    while want is not None:
        bg2, zc = want
        mode = ("16", "24a", "24b")[int(rng.integers(3))]
        crc_type, table = tbs_by_zc(bg2, mode)
        if zc in table:
            tbs = int(rng.choice(table[zc]))
            break
    while want is None:
        bg2 = int(rng.integers(2))
        mode = ("none", "16", "24a", "24b")[int(rng.integers(4))]
        crc_type, table = tbs_by_zc(bg2, mode)
        if not table:
            continue
        wanted = ZC_PREFERRED[index % len(ZC_PREFERRED)]
        zc = wanted if wanted in table and rng.random() < 0.7 else int(rng.choice(sorted(table)))
        tbs = int(rng.choice(table[zc]))
        break

    desc = seg.Descriptor(crc_type=crc_type, bg2=bg2, tbs=tbs, zc=zc, qm=1, layers=1, g=1 << 20)
    status, sg, _ = seg.validate(desc)
    assert status == seg.ST_OK
    return bg2, crc_type, tbs, sg


def fill_block(rng, bg2, sg, block, qm, rv, e, ncb, soft, amplitude, ebn0_db):
    n = sg.n
    k0 = seg.k0_of(bg2, rv, ncb, n, sg.zc)
    fs, fe = sg.filler_range()
    bits = rm.rate_match(tx.buffer_bits(block, bg2, sg.zc), e, qm, k0, ncb, fs, fe)
    sigma = tx.sigma_for(amplitude, sg.kp / e, ebn0_db)
    llrs = np.maximum(tx.noisy_llrs(bits, amplitude, sigma, rng), -127)
    return rm.recover(llrs, soft, qm, k0, ncb, fs, fe, sg.zc)



def block_cfg(bg2, sg, max_iter, et_mode, offset):
    """Bench settings of one block from its segmentation."""
    return {
        "bg2": bg2,
        "zc": sg.zc,
        "ils": sg.ils,
        "kp": sg.kp,
        "k": sg.k,
        "f": sg.f,
        "c": sg.c,
        "cb_crc_sel": sg.cb_crc_sel,
        "max_iter": max_iter,
        "et_mode": et_mode,
        "offset": offset,
    }

def make_case(rng, index, want=None):
    bg2, crc_type, tbs, sg = draw_block(rng, index, want)
    tb_bits = np.zeros(tbs, dtype=np.uint8) if rng.random() < 0.1 else rng.integers(0, 2, tbs).astype(np.uint8)
    r = int(rng.integers(sg.c))
    block = tx.code_blocks(tb_bits, crc_type, sg)[r]

    ncb = sg.n
    if rng.random() < 0.15:
        ncb = int(rng.integers(sg.k, sg.n + 1))

    # RV1 and RV2 alone carry little systematic data, so they get a low rate or
    # ride on top of an RV0 transmission.
    combined = rng.random() < 0.2
    rv = int(rng.choice(4, p=[0.55, 0.1, 0.1, 0.25]))
    rate = rng.uniform(0.3, 0.67 if bg2 else 0.92)
    if rv in (1, 2) and not combined:
        rate = rng.uniform(0.2, 0.45)
    qm = int(rng.choice([1, 2, 4, 6, 8]))
    e = int(ncb * rng.uniform(1.05, 2.5)) if rng.random() < 0.1 else int(sg.kp / rate)
    e = max(qm, e // qm * qm)

    # Check messages saturate at 63, so large LLR scales converge slowly, and
    # an offset above a quarter of the scale starves them.
    offset = int(rng.integers(4)) if rng.random() < 0.8 else int(rng.integers(4, 16))
    amplitude = float(rng.uniform(4, 16)) if rng.random() < 0.8 else float(rng.uniform(16, 40))
    if rng.random() < 0.9:
        amplitude = max(amplitude, 4.0 * offset)
    ebn0_db = float(rng.uniform(-1.0, 1.5)) if rng.random() < 0.15 else float(rng.uniform(2.5, 6.0))

    soft = np.zeros(ncb, dtype=np.int32)
    first_rv = 0 if combined else rv
    soft, has_data = fill_block(rng, bg2, sg, block, qm, first_rv, e, ncb, soft, amplitude, ebn0_db)
    if combined:
        soft, more = fill_block(rng, bg2, sg, block, qm, int(rng.integers(1, 4)), e, ncb, soft, amplitude, ebn0_db)
        has_data |= more
    if rng.random() < 0.08:
        soft[:] = 0

    max_iter = int(rng.integers(4, 13)) if rng.random() < 0.85 else int(rng.integers(1, 4))
    et_mode = int(rng.integers(3)) if crc_type != seg.CRC_NONE else int(rng.integers(2))
    cfg = block_cfg(bg2, sg, max_iter, et_mode, offset)
    result = ldpc.decode(
        soft,
        has_data,
        bg2,
        sg.zc,
        sg.kp,
        sg.k,
        ncb,
        cfg["max_iter"],
        cfg["et_mode"],
        cfg["offset"],
        sg.cb_crc_sel,
    )
    return cfg, soft, has_data, result


def et_crc_case(rng, index, stop):
    """A random ET CRC block that passes at its last iteration (stop "last"),
    at the one before it ("before_last"), in an iteration that also converged
    ("converged"), or never passes ("never"), or a NO_DATA block ("no_data")."""
    while True:
        # Zc 384 is the preferred size of index 17.
        cfg, soft, has_data, _ = make_case(rng, 17 if stop == "before_last" else index)
        if cfg["cb_crc_sel"] == 3:
            continue
        # Short iterations with long checks let the check verdict come after
        # the last iteration's rows.
        if stop == "before_last" and (len(ldpc.active_rows(cfg["bg2"], has_data)) > 4 or cfg["zc"] < 300 or cfg["bg2"]):
            continue
        decode = functools.partial(
            ldpc.decode, soft, has_data, cfg["bg2"], cfg["zc"], cfg["kp"], cfg["k"], len(soft)
        )
        probe = decode(12, 2, cfg["offset"], cfg["cb_crc_sel"]) if stop != "no_data" else None
        if stop == "no_data":
            soft[:] = 0
            cfg["max_iter"] = int(rng.integers(3, 13))
        elif stop == "converged":
            settled = decode(12, 1, cfg["offset"], cfg["cb_crc_sel"])
            if not probe.crc_ok or probe.iterations >= 12 or settled.iterations != probe.iterations:
                continue
            cfg["max_iter"] = 12
        elif stop == "never":
            if probe.crc_ok or probe.no_data:
                continue
            cfg["max_iter"] = 12
        else:
            wanted = 2 if stop == "last" else 3
            if not probe.crc_ok or probe.iterations < wanted:
                continue
            cfg["max_iter"] = probe.iterations + (0 if stop == "last" else 1)
        cfg["et_mode"] = 2
        result = decode(cfg["max_iter"], 2, cfg["offset"], cfg["cb_crc_sel"])
        return cfg, soft, has_data, result


def overlap_case(rng, bg2, zc):
    """A random block of the given base graph and lifting size that decodes
    with a passing code-block CRC."""
    while True:
        cfg, soft, has_data, res = make_case(rng, 0, (bg2, zc))
        if cfg["cb_crc_sel"] != 3 and res.crc_ok and not res.no_data:
            return cfg, soft, has_data, res


FIELDS = ("bg2", "zc", "ils", "kp", "k", "f", "c", "cb_crc_sel", "max_iter", "et_mode", "offset")


# ET CRC blocks that pass their CRC with a negative filler posterior, one recipe
# a line. The search that found them is --find-filler.
FILLER_BLOCKS = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "engine_filler_blocks.txt"
FILLER_FIELDS = ("seed", "bg2", "tbs", "qm", "e", "offset", "amplitude", "ebn0_db", "max_iter")


def filler_block(recipe):
    """ET CRC block of an RV0 transmission of a CRC16 transport block, with
    the bits and the noise drawn from the recipe's seed."""
    rng = np.random.default_rng(recipe["seed"])
    bg2, tbs, qm, e = recipe["bg2"], recipe["tbs"], recipe["qm"], recipe["e"]
    zc = seg.code_block_geometry(tbs, seg.CRC_16, bg2)[6]
    desc = seg.Descriptor(crc_type=seg.CRC_16, bg2=bg2, tbs=tbs, zc=zc, qm=qm, layers=1, g=e)
    status, sg, _ = seg.validate(desc)
    assert status == seg.ST_OK and sg.c == 1
    block = tx.code_blocks(rng.integers(0, 2, tbs).astype(np.uint8), seg.CRC_16, sg)[0]
    soft = np.zeros(sg.n, dtype=np.int32)
    soft, has_data = fill_block(rng, bg2, sg, block, qm, 0, e, sg.n, soft, recipe["amplitude"], recipe["ebn0_db"])
    cfg = block_cfg(bg2, sg, recipe["max_iter"], seg.ET_CRC, recipe["offset"])
    result = ldpc.decode(
        soft, has_data, bg2, sg.zc, sg.kp, sg.k, sg.n, recipe["max_iter"], seg.ET_CRC, recipe["offset"], sg.cb_crc_sel
    )
    return cfg, soft, has_data, result


def filler_decides(cfg, result):
    """The block passes its CRC with the filler bits as 0 and fails it with
    the signs of the filler posteriors."""
    if not result.crc_ok or not result.filler_signs.any():
        return False
    hard = result.hard.copy()
    hard[cfg["kp"] : cfg["k"]] = result.filler_signs
    return not ldpc.crc_passes(hard, cfg["cb_crc_sel"])


def filler_cases(max_zc=tables.MAX_LANES):
    """Blocks of FILLER_BLOCKS up to a lifting size. A recipe that no longer
    gives a negative filler posterior at the passing check is an error."""
    cases = []
    for line in FILLER_BLOCKS.read_text(encoding="ascii").splitlines():
        values = line.split("#")[0].split()
        if not values:
            continue
        recipe = {name: (float if name in ("amplitude", "ebn0_db") else int)(value)
                  for name, value in zip(FILLER_FIELDS, values, strict=True)}
        cfg, soft, has_data, result = filler_block(recipe)
        if not filler_decides(cfg, result):
            raise ValueError(f"{FILLER_BLOCKS.name}: no negative filler posterior decides the CRC of {line}")
        if cfg["zc"] <= max_zc:
            cases.append((cfg, soft, has_data, result))
    return cases


def find_filler(seed, seconds, max_zc=16):
    """Print recipes of noisy BG2 blocks at low rates, where negative filler
    posteriors are least rare."""
    rng = np.random.default_rng(seed)
    sizes = [zc for zc in sorted(tbs_by_zc(1, "16")[1]) if zc <= max_zc]
    end = time.monotonic() + seconds
    while time.monotonic() < end:
        zc = sizes[int(rng.integers(len(sizes)))]
        tbs = int(rng.choice(tbs_by_zc(1, "16")[1][zc]))
        kp = seg.code_block_geometry(tbs, seg.CRC_16, 1)[4]
        if kp == 10 * zc:
            continue
        e = int(kp / rng.uniform(0.08, 0.2)) // 2 * 2
        recipe = {
            "seed": int(rng.integers(1 << 31)),
            "bg2": 1,
            "tbs": tbs,
            "qm": 2,
            "e": e,
            "offset": int(rng.integers(16)),
            "amplitude": round(float(rng.uniform(30, 80)), 1),
            "ebn0_db": round(float(rng.uniform(-1.0, 2.0)), 2),
            "max_iter": 25,
        }
        cfg, _, _, result = filler_block(recipe)
        if filler_decides(cfg, result) and result.iterations < recipe["max_iter"]:
            print(" ".join(str(recipe[name]) for name in FILLER_FIELDS), f"# Zc {zc}, {result.iterations} iterations",
                  flush=True)


ET_STOPS = ("last", "before_last", "converged", "never", "no_data")


# Block pairs whose second block starts while the first one's readout drains:
# base graph and Zc of each block, and the hd_o stall at the first block's
# first hard-bit word. Above Zc 256 the readout is slow enough without a stall.
OVERLAP_PAIRS = (
    (0, 384, 0, 176, 0),
    (0, 384, 1, 104, 0),
    (0, 320, 1, 120, 0),
    (0, 176, 1, 120, 60),
    (0, 104, 1, 208, 60),
)


def write_case(files, index, cfg, soft, has_data, res, extra=()):
    cases, sb_file, exp_file = files
    cases.write(" ".join(str(v) for v in [index] + [cfg[f] for f in FIELDS] + list(extra)) + "\n")

    sb_file.write(f"{has_data:017x}\n")
    for column in vecio.buffer_columns(soft, cfg["zc"]):
        sb_file.write(vecio.lanes_hex(column) + "\n")

    exp_file.write(f"{res.iterations} {res.syn_ok} {res.crc_ok} {res.no_data}\n")
    zc = cfg["zc"]
    for col in range(tables.SYS_COLS):
        bits = res.hard[col * zc : (col + 1) * zc] if col * zc < cfg["k"] else []
        exp_file.write(vecio.bits_hex(bits) + "\n")


def write_overlap(seed, out):
    # Own generator, so the single-block vectors of a seed stay as they were.
    rng = np.random.default_rng([seed, 1])
    with vecio.open_out(out, "overlap_cases.txt") as cases, vecio.open_out(
        out, "overlap_sb.txt"
    ) as sb_file, vecio.open_out(out, "overlap_exp.txt") as exp_file:
        cases.write("# case " + " ".join(FIELDS) + " stall\n")
        for pair, (bg2_a, zc_a, bg2_b, zc_b, stall) in enumerate(OVERLAP_PAIRS):
            for block, (bg2, zc) in enumerate(((bg2_a, zc_a), (bg2_b, zc_b))):
                cfg, soft, has_data, res = overlap_case(rng, bg2, zc)
                write_case(
                    (cases, sb_file, exp_file), 2000 + 2 * pair + block, cfg, soft, has_data, res,
                    [stall if block == 0 else 0]
                )


def write_vectors(seed, count, out, et_cases=False):
    rng = np.random.default_rng(seed)
    total = count + (len(ET_STOPS) if et_cases else 0)
    summary = {"converged": 0, "passed": 0, "no_data": 0, "zc": set()}
    with vecio.open_out(out, "engine_cases.txt") as cases, vecio.open_out(
        out, "engine_sb.txt"
    ) as sb_file, vecio.open_out(out, "engine_exp.txt") as exp_file:
        cases.write("# case " + " ".join(FIELDS) + "\n")
        for index in range(total):
            if index < count:
                cfg, soft, has_data, res = make_case(rng, index)
            else:
                cfg, soft, has_data, res = et_crc_case(rng, index, ET_STOPS[index - count])
            write_case((cases, sb_file, exp_file), index, cfg, soft, has_data, res)
            zc = cfg["zc"]

            summary["converged"] += res.syn_ok
            summary["passed"] += res.crc_ok if cfg["cb_crc_sel"] != 3 else res.syn_ok
            summary["no_data"] += res.no_data
            summary["zc"].add(zc)
        for index, (cfg, soft, has_data, res) in enumerate(filler_cases() if et_cases else [], total):
            write_case((cases, sb_file, exp_file), index, cfg, soft, has_data, res)
            summary["passed"] += res.crc_ok
            summary["zc"].add(cfg["zc"])
    return summary


def main():
    parser = argparse.ArgumentParser(description="Engine vectors")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int)
    parser.add_argument("--out")
    parser.add_argument(
        "--et-cases", action="store_true", help="add ET CRC blocks that stop late or never, and the filler blocks"
    )
    parser.add_argument(
        "--overlap-cases", action="store_true", help="add block pairs that overlap a readout and the next load"
    )
    parser.add_argument(
        "--find-filler", type=float, metavar="SECONDS", help="only search for filler block recipes for that long"
    )
    args = parser.parse_args()
    if args.find_filler is not None:
        find_filler(args.seed, args.find_filler)
        return
    if args.count is None or args.out is None:
        parser.error("--count and --out are required")
    summary = write_vectors(args.seed, args.count, args.out, args.et_cases)
    if args.overlap_cases:
        write_overlap(args.seed, args.out)
    print(
        f"{args.count} cases, {summary['passed']} pass, {summary['converged']} syn_ok, "
        f"{summary['no_data']} no_data, {len(summary['zc'])} lifting sizes"
    )


if __name__ == "__main__":
    main()
