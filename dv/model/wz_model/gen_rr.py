import argparse

import numpy as np

from . import gen_engine, rm, seg, vecio

KINDS = ("plain", "repeat", "lbrm_rv3", "prior", "small_zc", "plain", "prior", "repeat")
QM_VALUES = (1, 2, 4, 6, 8)


def make_case(rng, index):
    kind = KINDS[index % len(KINDS)]
    while True:
        bg2, _, _, sg = gen_engine.draw_block(rng, index)
        if kind != "small_zc" or sg.zc <= 16:
            break

    qm = QM_VALUES[index % len(QM_VALUES)]
    layers = int(rng.integers(1, 5))
    unit = qm * layers
    rv = int(rng.integers(4))
    ncb = sg.n
    if kind == "lbrm_rv3":
        rv = 3
        ncb = sg.k if rng.random() < 0.5 else int(rng.integers(sg.k, sg.n + 1))
    elif rng.random() < 0.2:
        ncb = int(rng.integers(sg.k, sg.n + 1))
    k0 = seg.k0_of(bg2, rv, ncb, sg.n, sg.zc)
    fs, fe = sg.filler_range()
    span = ncb - (min(fe, ncb) - min(fs, ncb))

    if kind == "repeat":
        e = int(span * rng.uniform(1.1, 3.5))
    elif kind == "lbrm_rv3":
        # long enough to wrap from Ncb to 0 and run through the filler
        e = int((ncb - k0) + fe + rng.integers(1, max(2, span // 4)))
    else:
        e = int(rng.integers(1, 2 * span))
    e = max(unit, e // unit * unit)

    if kind == "repeat" or rng.random() < 0.2:
        llrs = rng.choice([-1, 1], e) * rng.integers(90, 128, e)
    else:
        llrs = rng.integers(-127, 128, e)

    prior = np.zeros(ncb, dtype=np.int32)
    prior_present = kind == "prior" or rng.random() < 0.15
    if prior_present:
        prior = rng.integers(-127, 128, ncb).astype(np.int32)
        if rng.random() < 0.5:
            prior[rng.random(ncb) < 0.5] = 0
        prior[fs:fe] = 0

    soft, touched = rm.recover(llrs, prior, qm, k0, ncb, fs, fe, sg.zc)
    fields = (bg2, sg.zc, sg.kp, sg.k, sg.f, ncb, k0, qm, e, int(prior_present))
    return fields, llrs, prior, soft, touched


def write_vectors(seed, count, out):
    rng = np.random.default_rng(seed)
    with vecio.open_out(out, "rr_cases.txt") as cases, vecio.open_out(
        out, "rr_llr.txt"
    ) as llr_file, vecio.open_out(out, "rr_prior.txt") as prior_file, vecio.open_out(
        out, "rr_exp.txt"
    ) as exp_file:
        cases.write("# case bg2 zc kp k f ncb k0 qm e prior_present\n")
        for index in range(count):
            fields, llrs, prior, soft, touched = make_case(rng, index)
            zc = fields[1]
            cases.write(" ".join(str(v) for v in (index,) + fields) + "\n")
            llr_file.write("".join(f"{v & 0xFF:02x}\n" for v in llrs.tolist()))
            for column in vecio.buffer_columns(prior, zc):
                prior_file.write(vecio.lanes_hex(column) + "\n")
            for column in vecio.buffer_columns(soft, zc):
                exp_file.write(vecio.lanes_hex(column) + "\n")
            exp_file.write(f"{touched:017x}\n")


def main():
    parser = argparse.ArgumentParser(description="Rate-recovery vectors")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    write_vectors(args.seed, args.count, args.out)
    print(f"{args.count} cases written to {args.out}")


if __name__ == "__main__":
    main()
