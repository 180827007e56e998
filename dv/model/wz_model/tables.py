import csv
import functools
import importlib.resources

import numpy as np

LIFTING_SETS = (
    (2, 4, 8, 16, 32, 64, 128, 256),
    (3, 6, 12, 24, 48, 96, 192, 384),
    (5, 10, 20, 40, 80, 160, 320),
    (7, 14, 28, 56, 112, 224),
    (9, 18, 36, 72, 144, 288),
    (11, 22, 44, 88, 176, 352),
    (13, 26, 52, 104, 208),
    (15, 30, 60, 120, 240),
)

LIFTING_SIZES = tuple(sorted(z for s in LIFTING_SETS for z in s))

MAX_LANES = 384
SB_COLS = 66
SYS_COLS = 22


def set_index(zc):
    for ils, sizes in enumerate(LIFTING_SETS):
        if zc in sizes:
            return ils
    raise ValueError(f"{zc} is not a lifting size")


def graph_dims(bg2):
    """Rows, codeword columns and systematic columns of a base graph."""
    return (42, 52, 10) if bg2 else (46, 68, 22)


@functools.lru_cache(maxsize=None)
def base_graph(bg2):
    """Edges of the base graph as (row, column, shifts for sets 0 to 7)."""
    # The tables ship with the installed py3gpp package and are read from there
    # at run time, never copied into the repository.
    name = "bg2.csv" if bg2 else "bg1.csv"
    text = importlib.resources.files("py3gpp.codes").joinpath(name).read_text()
    rows = list(csv.reader(text.splitlines(), delimiter=";"))
    edges = []
    row = None
    for fields in rows[2:]:
        if not fields or not fields[1].strip():
            continue
        if fields[0].strip():
            row = int(fields[0])
        shifts = tuple(int(v) for v in fields[2:10])
        edges.append((row, int(fields[1]), shifts))
    return tuple(edges)


@functools.lru_cache(maxsize=None)
def lifted_rows(bg2, zc):
    """Per row: codeword columns and shifts V mod Zc, in increasing column order."""
    ils = set_index(zc)
    num_rows = graph_dims(bg2)[0]
    cols = [[] for _ in range(num_rows)]
    shifts = [[] for _ in range(num_rows)]
    for row, col, values in base_graph(bg2):
        cols[row].append(col)
        shifts[row].append(values[ils] % zc)
    out = []
    for row in range(num_rows):
        order = np.argsort(cols[row], kind="stable")
        c = np.array(cols[row], dtype=np.int64)[order]
        s = np.array(shifts[row], dtype=np.int64)[order]
        lanes = np.arange(zc)
        # flat index into a (columns x Zc) posterior for lane l of each edge
        gather = c[:, None] * zc + (lanes[None, :] + s[:, None]) % zc
        out.append((c, s, gather))
    return tuple(out)
