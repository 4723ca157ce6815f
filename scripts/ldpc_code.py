#!/usr/bin/env python3
"""Choose the LDPC base matrix and write rtl/ldpc/pnf_ldpc_code_pkg.sv and doc/units/ldpc_table.rst."""

import argparse
import itertools
import pathlib
import random

import numpy as np

SEED = 1
RESTARTS = 48
SWEEPS = 40

Z = 144
ROWS = 7
COLS = 64
MSG_COLS = 57
MAX_ROW_DEG = 27
FOUR_CYCLE_COST = 1 << 20

ROOT = pathlib.Path(__file__).resolve().parent.parent
PKG_PATH = ROOT / "rtl" / "ldpc" / "pnf_ldpc_code_pkg.sv"
TABLE_PATH = ROOT / "doc" / "units" / "ldpc_table.rst"


def parity_part(shift):
    shift[0, 57] = 1
    shift[3, 57] = 0
    shift[6, 57] = 1
    for j in range(6):
        shift[j, 58 + j] = 0
        shift[j + 1, 58 + j] = 0


def row_triples():
    adjacent = {frozenset((r, (r + 1) % ROWS)) for r in range(ROWS)}
    return [t for t in itertools.combinations(range(ROWS), 3)
            if not any(frozenset(pair) in adjacent for pair in itertools.combinations(t, 2))]


def place_columns(rng):
    triples = row_triples()
    shift = np.full((ROWS, COLS), -1, dtype=np.int64)
    parity_part(shift)
    degree = (shift >= 0).sum(axis=1)

    # even share per triple, the rest to the triples that keep the degrees level
    share = [MSG_COLS // len(triples)] * len(triples)
    for _ in range(MSG_COLS - sum(share)):
        loads = degree.copy()
        for index, triple in enumerate(triples):
            loads[list(triple)] += share[index]
        best = min(max(loads[list(t)]) for t in triples)
        share[rng.choice([i for i, t in enumerate(triples) if max(loads[list(t)]) == best])] += 1

    order = [i for i in range(len(triples)) for _ in range(share[i])]
    rng.shuffle(order)
    for column, index in enumerate(order):
        for row in triples[index]:
            shift[row, column] = 0
    return shift


def pair_columns(shift):
    valid = shift >= 0
    return {(a, b): np.flatnonzero(valid[a] & valid[b]) for a in range(ROWS) for b in range(ROWS) if a != b}


def entry_cost(shift, pairs, row, column):
    """4-cycle and 6-cycle counts through base entry (row, column) for each of the Z shifts."""
    four = np.zeros(Z, dtype=np.int64)
    six = np.zeros(Z, dtype=np.int64)
    others = [a for a in np.flatnonzero(shift[:, column] >= 0) if a != row]
    for a in others:
        base = shift[a, column]

        cols = pairs[(row, a)]
        cols = cols[cols != column]
        np.add.at(four, (base - (shift[a, cols] - shift[row, cols])) % Z, 1)

        for t in range(ROWS):
            if t in (row, a):
                continue
            c2 = pairs[(a, t)]
            c2 = c2[c2 != column]
            c3 = pairs[(t, row)]
            c3 = c3[c3 != column]
            if len(c2) == 0 or len(c3) == 0:
                continue
            h2 = np.bincount((shift[a, c2] - shift[t, c2]) % Z, minlength=Z)
            h3 = np.bincount((shift[t, c3] - shift[row, c3]) % Z, minlength=Z)
            full = np.convolve(h2, h3)
            conv = full[:Z].copy()
            conv[:Z - 1] += full[Z:]
            # a column holding row, a and t cannot be both c2 and c3
            both = np.intersect1d(c2, c3)
            if len(both):
                np.subtract.at(conv, (shift[a, both] - shift[row, both]) % Z, 1)
            six += conv[(base - np.arange(Z)) % Z]
    return four, six


def cycle_counts(shift):
    """Base cycles closed by the shifts, each lifting to Z cycles of H."""
    pairs = pair_columns(shift)
    four = six = 0
    for row in range(ROWS):
        for column in np.flatnonzero(shift[row] >= 0):
            f, s = entry_cost(shift, pairs, row, column)
            four += f[shift[row, column]]
            six += s[shift[row, column]]
    return four // 4, six // 6


def descend(shift, rng):
    pairs = pair_columns(shift)
    entries = [(r, c) for c in range(MSG_COLS) for r in np.flatnonzero(shift[:, c] >= 0)]
    for r, c in entries:
        shift[r, c] = rng.randrange(Z)
    for _ in range(SWEEPS):
        rng.shuffle(entries)
        moved = False
        for r, c in entries:
            four, six = entry_cost(shift, pairs, r, c)
            cost = four * FOUR_CYCLE_COST + six
            if cost[shift[r, c]] == cost.min():
                continue
            shift[r, c] = rng.choice(np.flatnonzero(cost == cost.min()).tolist())
            moved = True
        if not moved:
            break
    return shift


def search():
    rng = random.Random(SEED)
    layout = place_columns(rng)
    best = None
    for _ in range(RESTARTS):
        shift = descend(layout.copy(), rng)
        four, six = cycle_counts(shift)
        if four == 0 and (best is None or six < best[1]):
            best = (shift, six)
        if best is not None and best[1] == 0:
            break
    if best is None:
        raise SystemExit("no 4-cycle-free choice found")
    return best[0]


def schedule(shift):
    order = []
    for row in range(ROWS):
        next_col = 58 + row if row < ROWS - 1 else 57
        prev_col = 57 if row == 0 else 57 + row
        middle = [c for c in np.flatnonzero(shift[row] >= 0) if c not in (next_col, prev_col)]
        order.append([next_col] + middle + [prev_col])
    return order


def write_package(shift, order):
    degree = [len(o) for o in order]
    lines = [
        "// generated by scripts/ldpc_code.py, do not edit",
        "package pnf_ldpc_code_pkg;",
        "",
        "  import pnf_pkg::*;",
        "",
        "  localparam logic [LDPC_ROWS-1:0][LDPC_COLS-1:0] LDPC_BASE_VALID = '{",
    ]
    for row in range(ROWS):
        bits = sum(1 << c for c in range(COLS) if shift[row, c] >= 0)
        sep = "," if row < ROWS - 1 else ""
        lines.append(f"    {row}: 64'h{bits:016x}{sep}")
    lines += ["  };", "", "  localparam logic [LDPC_ROWS-1:0][LDPC_COLS-1:0][LDPC_SHIFT_W-1:0] LDPC_BASE_SHIFT = '{"]
    for row in range(ROWS):
        lines.append(f"    {row}: '{{")
        items = [f"{c}: 8'd{shift[row, c]}" for c in range(COLS) if shift[row, c] >= 0] + ["default: 8'd0"]
        lines += [f"      {item}," for item in items[:-1]] + [f"      {items[-1]}"]
        lines.append("    }," if row < ROWS - 1 else "    }")
    lines += [
        "  };",
        "",
        "  // each layer's entries in schedule order: the column shared with the next layer first,",
        "  // the column shared with the previous layer last (unused slots: column 0, shift 0)",
        "  localparam logic [LDPC_ROWS-1:0][4:0] LDPC_ROW_DEG = '{",
    ]
    lines += [f"    {row}: 5'd{degree[row]}" + ("," if row < ROWS - 1 else "") for row in range(ROWS)]
    for name, width, values in (("LDPC_ROW_COL", "5:0", lambda r: order[r]),
                                ("LDPC_ROW_SHIFT", "LDPC_SHIFT_W-1:0", lambda r: [shift[r, c] for c in order[r]])):
        size = "6'd" if name == "LDPC_ROW_COL" else "8'd"
        lines += ["  };", "", f"  localparam logic [LDPC_ROWS-1:0][LDPC_MAX_ROW_DEG-1:0][{width}] {name} = '{{"]
        for row in range(ROWS):
            lines.append(f"    {row}: '{{")
            items = [f"{k}: {size}{v}" for k, v in enumerate(values(row))] + [f"default: {size}0"]
            lines += [f"      {item}," for item in items[:-1]] + [f"      {items[-1]}"]
            lines.append("    }," if row < ROWS - 1 else "    }")
    lines += ["  };", "", "endpackage", ""]
    PKG_PATH.parent.mkdir(parents=True, exist_ok=True)
    PKG_PATH.write_text("\n".join(lines))


def write_table(shift, six):
    degree = (shift >= 0).sum(axis=1)
    out = [
        ".. generated by scripts/ldpc_code.py, do not edit",
        "",
        "Each table gives 16 block columns of the base matrix. An entry is the shift",
        "of its circulant, and \"-\" marks an all-zero block.",
        "",
    ]
    for first in range(0, COLS, 16):
        columns = range(first, first + 16)
        out += [
            f".. list-table:: Base matrix, block columns {first} to {first + 15}",
            "   :header-rows: 1",
            "   :stub-columns: 1",
            "",
            "   * - row",
        ]
        out += [f"     - {c}" for c in columns]
        for row in range(ROWS):
            out.append(f"   * - {row}")
            out += [f"     - {shift[row, c]}" if shift[row, c] >= 0 else "     - \\-" for c in columns]
        out.append("")
    out += [
        ".. list-table:: Row degrees",
        "   :header-rows: 1",
        "",
        "   * - block row",
        "     - message entries",
        "     - parity entries",
        "     - degree",
    ]
    for row in range(ROWS):
        out += [
            f"   * - {row}",
            f"     - {(shift[row, :MSG_COLS] >= 0).sum()}",
            f"     - {(shift[row, MSG_COLS:] >= 0).sum()}",
            f"     - {degree[row]}",
        ]
    out += [
        "",
        f"H has {degree.sum()} circulants. It has no 4-cycle, and its 6-cycle count is {six:,}.",
        "",
    ]
    TABLE_PATH.write_text("\n".join(out))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()

    shift = search()
    degree = (shift >= 0).sum(axis=1)
    assert degree.sum() == 186 and degree.max() <= MAX_ROW_DEG
    for c in range(MSG_COLS):
        rows = np.flatnonzero(shift[:, c] >= 0)
        assert len(rows) == 3 and all((b - a) % ROWS not in (1, ROWS - 1) for a, b in itertools.combinations(rows, 2))
    four, six = cycle_counts(shift)
    print(f"4-cycles: {four * Z}")
    print(f"6-cycles: {six * Z}")
    print(f"row degrees: {' '.join(str(d) for d in degree)}")

    write_package(shift, schedule(shift))
    write_table(shift, six * Z)


if __name__ == "__main__":
    main()
