#!/usr/bin/env python3
import argparse
import random

import numpy as np
from py3gpp.nrDLSCHInfo import getCBSInfo, getZarray
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

CRC_24A, CRC_16, CRC_NONE = 0, 1, 2
CRC_LEN = {CRC_24A: 24, CRC_16: 16, CRC_NONE: 0}
K_CB = {1: 8448, 2: 3840}
K0_SCALE = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
TBS_MAX = 1277992
G_MAX = (1 << 24) - 1
QM_VALUES = (1, 2, 4, 6, 8)
ROWS = 8


def lifting_set(zc):
    for index, row in enumerate(getZarray()):
        if zc in row:
            return index
    raise ValueError(zc)


def kb_of(bg, b):
    if bg == 1:
        return 22
    if b > 640:
        return 10
    if b > 560:
        return 9
    if b > 192:
        return 8
    return 6


def rate_match_layout(c, n, rv, g_prime):
    """Run py3gpp rate matching (Qm 1, one layer, Ncb = N) on codewords that hold
    their own positions, with position p of block r coded as r * n + p.

    The first element gives k0 and the element count per block gives the E split.
    """
    positions = np.arange(n)
    coded = np.stack([positions + r * n for r in range(c)], axis=1)
    out = nrRateMatchLDPC(coded, g_prime, rv, 'BPSK', 1).astype(np.int64)
    lengths = np.bincount(out // n, minlength=c)
    return int(out[0]) % n, [int(x) for x in lengths]


def buffer_order(ncb, k0, fill_start, fill_end):
    """Circular-buffer positions in rate-matching order, filler skipped."""
    return [p for p in list(range(k0, ncb)) + list(range(0, k0))
            if not fill_start <= p < fill_end]


def expected(case):
    bg = 2 if case['bg2'] else 1
    tbs = case['tbs']
    b = tbs + CRC_LEN[case['crc']]
    info = getCBSInfo(b, bg)
    c = int(info['C'])
    zc = int(info['Zc'])
    k = int(info['K'])
    f = int(info['F'])
    kp = k - f
    l_cb = int(info['Lcb'])
    n = (66 if bg == 1 else 50) * zc
    ncb = min(n, case['n_ref']) if case['lbrm'] else n

    lqm = case['layers'] * case['qm']
    g_prime = case['g'] // lqm
    k0_full, lengths = rate_match_layout(c, n, case['rv'], g_prime)
    # py3gpp has no limited-buffer rate matching, so k0 follows TS 38.212 table 5.4.2.1-2 there
    if case['lbrm']:
        k0 = (K0_SCALE[bg][case['rv']] * ncb // n) * zc
    else:
        k0 = k0_full
    e_floor = min(lengths) * lqm
    e_ceil = max(lengths) * lqm
    n_e0 = lengths.count(min(lengths)) if e_floor != e_ceil else c
    assert all(x == lengths[0] for x in lengths[:n_e0])

    fill_start = kp - 2 * zc
    fill_end = k - 2 * zc
    order = buffer_order(ncb, k0, fill_start, fill_end)
    rows = []
    for e in (e_floor, e_ceil):
        for i in range(ROWS):
            p = order[(i * e // case['qm']) % len(order)]
            rows.append((2 + p // zc, p % zc))

    return [
        1, c, b, kp, k, kb_of(bg, b), zc, lifting_set(zc), f, l_cb, n, ncb, k0,
        e_floor, e_ceil, n_e0 & 0xFF,
        1 if c == 1 or (tbs + 24) % (8 * c) == 0 else 0,
        kp // zc, kp % zc,
    ] + [v for row in rows for v in row]


def crc_for(tbs, bg, rng):
    options = [CRC_24A if tbs > 3824 else CRC_16]
    if tbs <= K_CB[bg]:
        options.append(CRC_NONE)
    return rng.choice(options)


def tbs_table(bg, crc):
    """TBS values of one CRC type, grouped by the lifting size they reach."""
    table = {}
    top = TBS_MAX if crc == CRC_24A else K_CB[bg] - CRC_LEN[crc]
    low = 3832 if crc == CRC_24A else 8
    if crc == CRC_16:
        top = min(top, 3824)
    for tbs in range(low, top + 1, 8):
        zc = int(getCBSInfo(tbs + CRC_LEN[crc], bg)['Zc'])
        table.setdefault(zc, []).append(tbs)
    return table


def make_case(rng, bg2, tbs, crc):
    bg = 2 if bg2 else 1
    b = tbs + CRC_LEN[crc]
    info = getCBSInfo(b, bg)
    c = int(info['C'])
    zc = int(info['Zc'])
    k = int(info['K'])
    n = (66 if bg == 1 else 50) * zc
    qm = rng.choice(QM_VALUES)
    layers = rng.randint(1, 4)
    lqm = qm * layers
    per_block = rng.choice([rng.randint(1, 40), rng.randint(1, 2 * n // lqm + 2),
                            rng.randint(n // lqm, 4 * n // lqm + 2)])
    g_prime = c * per_block + rng.randint(0, c - 1)
    g_prime = max(c, min(g_prime, G_MAX // lqm, 400000))
    lbrm = rng.random() < 0.4
    if lbrm:
        n_ref = rng.choice([rng.randint(k, n), n + rng.randint(0, 5000), (1 << 32) - 1, k])
    else:
        n_ref = rng.randint(0, (1 << 32) - 1)
    return {
        'slot': rng.randint(0, 7), 'bg2': bg2, 'crc': crc, 'tbs': tbs,
        'g': g_prime * lqm, 'qm': qm, 'layers': layers, 'rv': rng.randint(0, 3),
        'lbrm': int(lbrm), 'n_ref': n_ref,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    cases = []
    # every lifting size on both graphs
    for bg2 in (0, 1):
        bg = 2 if bg2 else 1
        small = tbs_table(bg, CRC_16)
        none = tbs_table(bg, CRC_NONE)
        for zc in sorted(set(small) | set(none)):
            choices = [(crc, table[zc]) for crc, table in ((CRC_16, small), (CRC_NONE, none))
                       if zc in table]
            crc, pool = rng.choice(choices)
            cases.append(make_case(rng, bg2, rng.choice(pool), crc))
        large = {}
        for tbs in range(3832, TBS_MAX + 1, 8 * 97):
            zc = int(getCBSInfo(tbs + 24, bg)['Zc'])
            large.setdefault(zc, []).append(tbs)
        for zc in sorted(large):
            cases.append(make_case(rng, bg2, rng.choice(large[zc]), CRC_24A))
        # Some small sizes need a TBS that is not a whole number of bytes.
        for zc in sorted(z for row in getZarray() for z in row):
            if zc in small or zc in none or zc in large:
                continue
            odd = [t for t in range(1, K_CB[bg] + 1)
                   if int(getCBSInfo(t, bg)['Zc']) == zc]
            if not odd:
                raise SystemExit(f'no TBS reaches Zc {zc} on BG{bg}')
            cases.append(make_case(rng, bg2, rng.choice(odd), CRC_NONE))

    # smallest payload, BG2 Zc 2 without CRC
    cases.append(make_case(rng, 1, 8, CRC_NONE))
    cases.append(make_case(rng, 0, 8, CRC_NONE))

    # random mix, including TBS that break the code-block byte alignment
    while len(cases) < 400:
        bg2 = rng.randint(0, 1)
        bg = 2 if bg2 else 1
        kind = rng.random()
        if kind < 0.4:
            tbs = 8 * rng.randint(1, K_CB[bg] // 8)
        elif kind < 0.85:
            tbs = 8 * rng.randint(479, TBS_MAX // 8)
        else:
            tbs = 8 * rng.randint(1, TBS_MAX // 8)
        cases.append(make_case(rng, bg2, tbs, crc_for(tbs, bg, rng)))

    # every RV with LBRM on and off, and a check that each listed value occurs
    for index, case in enumerate(cases[:40]):
        case['rv'] = index % 4
        case['lbrm'] = (index // 4) % 2
        if case['lbrm']:
            bg = 2 if case['bg2'] else 1
            info = getCBSInfo(case['tbs'] + CRC_LEN[case['crc']], bg)
            case['n_ref'] = int(info['K']) + index
    for key, values in (('qm', QM_VALUES), ('layers', range(1, 5)), ('rv', range(4)),
                        ('lbrm', (0, 1)), ('crc', (CRC_24A, CRC_16, CRC_NONE)), ('bg2', (0, 1))):
        missing = set(values) - {case[key] for case in cases}
        if missing:
            raise SystemExit(f'no case with {key} in {sorted(missing)}')

    with open(args.out, 'w', encoding='ascii') as out:
        for case in cases:
            fields = [case['slot'], case['bg2'], case['crc'], case['tbs'], case['g'], case['qm'],
                      case['layers'], case['rv'], case['lbrm'], case['n_ref']]
            out.write(' '.join(str(v) for v in fields + expected(case)) + '\n')
    print(f'{len(cases)} cases written to {args.out}')


if __name__ == '__main__':
    main()
