#!/usr/bin/env python3
"""Seeded fail maps for one analyzer channel."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import solver  # noqa: E402

ROWS = 1 << 17
COLS = 64
SPARE_ROWS = 8
SPARE_COLS = 4


# Bank-level patterns, each returning a list of (row, col) cells

def pick_rows(rng, count):
    return rng.sample(range(ROWS), count)


def pick_cols(rng, count):
    return rng.sample(range(COLS), count)


def pattern_single(rng, free_rows, free_cols):
    return [(rng.randrange(ROWS), rng.randrange(COLS))]


def pattern_sparse(rng, free_rows, free_cols):
    row_pool = pick_rows(rng, rng.randint(2, 14))
    col_pool = pick_cols(rng, rng.randint(2, 10))
    count = rng.randint(1, 70)
    return [(rng.choice(row_pool), rng.choice(col_pool)) for _ in range(count)]


def pattern_bound(rng, free_rows, free_cols):
    # Fill exactly 2 x free rows x free cols entries that the free spares cover
    rows = pick_rows(rng, free_rows + free_rows)
    cols = pick_cols(rng, free_cols + free_cols)
    spare_rows, other_rows = rows[:free_rows], rows[free_rows:]
    spare_cols, other_cols = cols[:free_cols], cols[free_cols:]
    cells = []
    for row in spare_rows:
        for col in other_cols:
            cells.append((row, col))
    for col in spare_cols:
        for row in other_rows:
            cells.append((row, col))
    if rng.random() < 0.5:
        # One more cell off every spare line, so the bank is just past the bound
        while True:
            cell = (rng.randrange(ROWS), rng.randrange(COLS))
            if cell[0] not in spare_rows and cell[1] not in spare_cols:
                cells.append(cell)
                break
    return cells


def pattern_cascade(rng, free_rows, free_cols):
    # Rows at the column limit, then columns at the row limit, in any order
    count_rows = rng.randint(1, max(free_rows, 1))
    rows = pick_rows(rng, count_rows + SPARE_ROWS + 2)
    line_rows, column_rows = rows[:count_rows], rows[count_rows:]
    column_count = rng.randint(1, max(free_cols, 1))
    cols = pick_cols(rng, column_count + free_cols + 1)
    x_cols, row_cols = cols[:column_count], cols[column_count:]
    cells = []
    for row in line_rows:
        for col in rng.sample(row_cols, min(free_cols, len(row_cols))):
            cells.append((row, col))
    for col in x_cols:
        for row in rng.sample(column_rows, free_rows + rng.randint(0, 1)):
            cells.append((row, col))
    return cells


def pattern_wordline(rng, free_rows, free_cols):
    cells = []
    for row in pick_rows(rng, rng.randint(1, free_rows + 1)):
        cells.extend((row, col) for col in range(COLS))
    cells.extend(pattern_sparse(rng, free_rows, free_cols)[: rng.randint(0, 12)])
    return cells


def pattern_bitline(rng, free_rows, free_cols):
    cells = []
    for col in pick_cols(rng, rng.randint(1, free_cols + 1)):
        start = rng.randrange(ROWS - 300)
        length = rng.randint(free_rows + 1, 300)
        cells.extend((row, col) for row in range(start, start + length))
    cells.extend(pattern_sparse(rng, free_rows, free_cols)[: rng.randint(0, 12)])
    return cells


def pattern_past_must(rng, free_rows, free_cols):
    # Line shorts one past the free spares of one kind
    if rng.random() < 0.5:
        cells = []
        for row in pick_rows(rng, free_rows + rng.randint(0, 1)):
            cells.extend((row, col) for col in pick_cols(rng, free_cols + 1))
        return cells
    cells = []
    for col in pick_cols(rng, free_cols + rng.randint(0, 1)):
        cells.extend((row, col) for row in pick_rows(rng, free_rows + 1))
    return cells


PATTERNS = [
    (pattern_single, 1),
    (pattern_sparse, 6),
    (pattern_bound, 3),
    (pattern_cascade, 3),
    (pattern_wordline, 2),
    (pattern_bitline, 1),
    (pattern_past_must, 2),
]


def random_seed(rng):
    if rng.random() < 0.6:
        return (0, 0)
    return (rng.randint(0, SPARE_ROWS), rng.randint(0, SPARE_COLS))


def order_fails(rng, cells_by_bank, storm):
    # Interleave the banks, shuffle, and repeat some words
    fails = [(bank, row, col) for bank, cells in cells_by_bank.items() for row, col in cells]
    if rng.random() < 0.5:
        rng.shuffle(fails)
    repeats = [rng.choice(fails) for _ in range(rng.randint(0, len(fails) // 4 + 1))] if fails else []
    for fail in repeats:
        fails.insert(rng.randrange(len(fails) + 1), fail)
    gaps = [0 if storm else rng.choice((0, 0, 0, 1, 2, 5)) for _ in fails]
    return fails, gaps


def seeded_map(rng, banks):
    seeds = [random_seed(rng) for _ in range(banks)]
    count = 1 if rng.random() < 0.5 else rng.randint(2, banks)
    weights = [weight for _, weight in PATTERNS]
    cells_by_bank = {}
    for bank in rng.sample(range(banks), count):
        free_rows = SPARE_ROWS - seeds[bank][0]
        free_cols = SPARE_COLS - seeds[bank][1]
        pattern = rng.choices([p for p, _ in PATTERNS], weights)[0]
        if pattern is pattern_bound and (free_rows == 0 or free_cols == 0):
            pattern = pattern_sparse
        cells_by_bank[bank] = pattern(rng, free_rows, free_cols)
    return seeds, cells_by_bank


def add_background(rng, banks, seeds, cells_by_bank, busy):
    # Give a few other banks ordinary faults, so the store swaps lines
    for bank in rng.sample([b for b in range(banks) if b not in busy], rng.randint(0, 2)):
        free_rows = SPARE_ROWS - seeds[bank][0]
        free_cols = SPARE_COLS - seeds[bank][1]
        cells_by_bank[bank] = pattern_sparse(rng, free_rows, free_cols)[: rng.randint(1, 20)]


def repaired_bank(rng):
    # Spares in use on earlier repairs, some of them faulty
    used_rows = rng.randint(0, SPARE_ROWS)
    used_cols = rng.randint(0, SPARE_COLS)
    if used_rows == 0 and used_cols == 0:
        used_rows = 1
    free_rows = SPARE_ROWS - used_rows
    free_cols = SPARE_COLS - used_cols
    repaired_rows = pick_rows(rng, used_rows)
    repaired_cols = pick_cols(rng, used_cols)
    cells = []

    # A faulty spare fails at the address it repairs
    for row in rng.sample(repaired_rows, rng.randint(0, min(2, used_rows))):
        if rng.random() < 0.3:
            cells.extend((row, col) for col in range(COLS))
        else:
            cells.extend((row, col) for col in pick_cols(rng, rng.randint(1, 3)))
    for col in rng.sample(repaired_cols, rng.randint(0, min(2, used_cols))):
        if rng.random() < 0.3:
            start = rng.randrange(ROWS - 200)
            cells.extend((row, col) for row in range(start, start + rng.randint(9, 200)))
        else:
            cells.extend((row, col) for row in pick_rows(rng, rng.randint(1, 4)))

    # Faults on good spares stay hidden, so new ones avoid the repaired lines
    pattern = rng.choice((pattern_single, pattern_sparse, pattern_sparse, pattern_cascade,
                          pattern_wordline, pattern_past_must))
    for row, col in pattern(rng, free_rows, free_cols):
        if row not in repaired_rows and col not in repaired_cols:
            cells.append((row, col))
    if not cells:
        cells.append((rng.choice(repaired_rows) if repaired_rows else 0, rng.randrange(COLS)))
    return (used_rows, used_cols), cells


def repaired_map(rng, banks):
    seeds = [(0, 0)] * banks
    cells_by_bank = {}
    for bank in rng.sample(range(banks), rng.randint(1, min(3, banks))):
        seeds[bank], cells_by_bank[bank] = repaired_bank(rng)
    add_background(rng, banks, seeds, cells_by_bank, set(cells_by_bank))
    return seeds, cells_by_bank


def all_spares_bank(rng):
    # Eight rows and four columns, each needed, some of them shorted lines
    for _ in range(50):
        rows = pick_rows(rng, SPARE_ROWS + 6)
        cols = pick_cols(rng, SPARE_COLS + 8)
        spare_rows, other_rows = rows[:SPARE_ROWS], rows[SPARE_ROWS:]
        spare_cols, other_cols = cols[:SPARE_COLS], cols[SPARE_COLS:]
        cells = set()
        for row in spare_rows:
            count = rng.randint(5, 8) if rng.random() < 0.2 else rng.randint(2, 4)
            cells.update((row, col) for col in rng.sample(other_cols, count))
        for col in spare_cols:
            if rng.random() < 0.2:
                start = rng.randrange(ROWS - 100)
                cells.update((row, col) for row in range(start, start + rng.randint(9, 100))
                             if row not in spare_rows)
            else:
                cells.update((row, col) for row in rng.sample(other_rows, rng.randint(2, 6)))
        ok, cover_rows, cover_cols = solver.solve(cells, SPARE_ROWS, SPARE_COLS)
        if ok and len(cover_rows) + len(cover_cols) == SPARE_ROWS + SPARE_COLS:
            break
    else:
        cells = set(pattern_bound_exact(rng))
    cells = list(cells)

    # One fault off the rows and columns used, in a fifth of the banks
    if rng.random() < 0.2:
        taken_rows = {row for row, _ in cells}
        taken_cols = {col for _, col in cells}
        while True:
            cell = (rng.randrange(ROWS), rng.randrange(COLS))
            if cell[0] not in taken_rows and cell[1] not in taken_cols:
                cells.append(cell)
                break
    return cells


def pattern_bound_exact(rng):
    while True:
        cells = pattern_bound(rng, SPARE_ROWS, SPARE_COLS)
        if len(cells) == 2 * SPARE_ROWS * SPARE_COLS:
            return cells


def all_spares_map(rng, banks):
    seeds = [(0, 0)] * banks
    cells_by_bank = {}
    for bank in rng.sample(range(banks), rng.randint(1, min(2, banks))):
        cells_by_bank[bank] = all_spares_bank(rng)
    add_background(rng, banks, seeds, cells_by_bank, set(cells_by_bank))
    return seeds, cells_by_bank


def scattered_cells(rng, count, row_pool, col_pool):
    # Distinct cells with at most 4 a row and 8 a column, so none is must-repair
    cells = set()
    row_load = {}
    col_load = {}
    attempts = 0
    while len(cells) < count and attempts < 20 * count:
        attempts += 1
        cell = (rng.choice(row_pool), rng.choice(col_pool))
        if cell in cells or row_load.get(cell[0], 0) >= SPARE_COLS or \
                col_load.get(cell[1], 0) >= SPARE_ROWS:
            continue
        cells.add(cell)
        row_load[cell[0]] = row_load.get(cell[0], 0) + 1
        col_load[cell[1]] = col_load.get(cell[1], 0) + 1
    return list(cells)


def store_full_bank(rng):
    variant = rng.randrange(4)
    if variant == 0:
        # Exactly at the bound, covered by all spares
        return pattern_bound_exact(rng)
    if variant == 1:
        # At the bound, then one entry more than the store holds
        cells = pattern_bound_exact(rng)
        taken = {row for row, _ in cells}
        while True:
            cell = (rng.randrange(ROWS), rng.randrange(COLS))
            if cell[0] not in taken:
                return cells + [cell]
    if variant == 2:
        # At the bound, then a fifth fault on a spare row starts a cascade
        cells = pattern_bound_exact(rng)
        row_cols = {}
        for row, col in cells:
            row_cols.setdefault(row, set()).add(col)
        row = rng.choice([r for r, c in row_cols.items() if len(c) == SPARE_COLS])
        col = rng.choice([c for c in range(COLS) if c not in row_cols[row]])
        return cells + [(row, col)]
    # Sixty-four scattered faults that no line takes alone
    while True:
        cells = scattered_cells(rng, 64, pick_rows(rng, 20), pick_cols(rng, 10))
        if len(cells) == 64:
            return cells


def store_full_map(rng, banks):
    seeds = [(0, 0)] * banks
    cells_by_bank = {}
    for bank in rng.sample(range(banks), rng.randint(1, min(2, banks))):
        cells_by_bank[bank] = store_full_bank(rng)
    add_background(rng, banks, seeds, cells_by_bank, set(cells_by_bank))
    return seeds, cells_by_bank


def deep_search_bank(rng):
    # Sparse faults on a small grid, where the allocator explores most of its tree
    if rng.random() < 0.5:
        rows = pick_rows(rng, rng.randint(10, 16))
        cols = pick_cols(rng, rng.randint(6, 9))
        return scattered_cells(rng, rng.randint(24, 56), rows, cols)

    # Part of a bound pattern, sometimes with one fault off its lines
    cells = rng.sample(pattern_bound_exact(rng), rng.randint(30, 56))
    if rng.random() < 0.5:
        taken_rows = {row for row, _ in cells}
        cells.append((rng.choice(sorted(taken_rows)), rng.randrange(COLS)))
    return cells


def deep_search_map(rng, banks):
    seeds = [(0, 0)] * banks
    cells_by_bank = {}
    for bank in rng.sample(range(banks), rng.randint(1, min(3, banks))):
        cells_by_bank[bank] = deep_search_bank(rng)
    return seeds, cells_by_bank


KINDS = [
    ("mixed", seeded_map, 55),
    ("repaired", repaired_map, 15),
    ("allspares", all_spares_map, 10),
    ("storefull", store_full_map, 10),
    ("deepsearch", deep_search_map, 10),
]


# Directed maps

def dr11_cells(order):
    # Four fails in each of rows 0 to 7, six in each of columns 41 to 43, then
    # column 40 with nine failing rows. Without the re-check after column 40
    # is promoted, the 50 sparse faults exceed the bound of 2 x 8 x 3.
    rows = [(row, col) for row in range(8) for col in range(4 * row % 32, 4 * row % 32 + 4)]
    rows += [(2000 + 10 * col + k, col) for col in (41, 42, 43) for k in range(6)]
    column = [(1000 + k, 40) for k in range(9)]
    if order == "rows_first":
        return rows + column
    if order == "column_first":
        return column + rows
    mixed = rows + column
    random.Random(11).shuffle(mixed)
    return mixed


def directed_maps(banks):
    maps = []
    zero = [(0, 0)] * banks

    for order in ("rows_first", "column_first", "mixed"):
        maps.append((f"dr11_{order}", 1, zero, [(3, r, c) for r, c in dr11_cells(order)], False))

    # Word-line short flooding one bank while another runs a cascade
    flood = []
    cascade = [(5, r, c) for r, c in dr11_cells("rows_first")]
    short = [(2, 777, col) for col in range(COLS)]
    for k in range(max(len(cascade), len(short))):
        if k < len(cascade):
            flood.append(cascade[k])
        if k < len(short):
            flood.append(short[k])
        if k < len(short):
            flood.append((5, 1000 + (k % 9), 40))
    maps.append(("flood_during_cascade", 1, zero, flood, True))

    # Storm of distinct fails in every bank, then a repairable bank among dead ones
    rng = random.Random(7)
    storm = [(rng.randrange(banks), rng.randrange(ROWS), rng.randrange(COLS)) for _ in range(2000)]
    storm += [(0, 5, col) for col in range(COLS)] * 2
    maps.append(("storm_random", 1, zero, storm, True))
    storm_ok = [(bank, 9000 + bank, col) for col in range(COLS) for bank in range(banks)]
    maps.append(("storm_wordlines", 1, zero, storm_ok, True))

    # All spare columns in use, word-line fault through the repaired columns
    seeds = list(zero)
    seeds[6] = (0, 4)
    maps.append(("repaired_cols_wordline", 1, seeds, [(6, 500, col) for col in range(COLS)], False))

    # Bank at the full 64-entry bound beside other faulty banks
    rng = random.Random(64)
    cells = {0: pattern_bound(random.Random(640), 8, 4)[:64], 1: pattern_sparse(rng, 8, 4),
             banks - 1: pattern_cascade(rng, 8, 4)}
    fails = [(bank, r, c) for bank, group in cells.items() for r, c in group]
    rng.shuffle(fails)
    maps.append(("bound64_multibank", 1, zero, fails, False))

    # Aborted test: only early unrepairable verdicts stand
    fails = [(1, row, col) for row in range(9) for col in range(5)] + [(4, 3, 3)]
    maps.append(("incomplete", 0, zero, fails, False))

    # No spares left at all
    seeds = [(8, 4)] * banks
    maps.append(("no_spares", 1, seeds, [(2, 12, 12)], False))
    return maps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--banks", type=int, default=16)
    parser.add_argument("--count", type=int, default=10000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kinds", default=",".join(name for name, _, _ in KINDS))
    parser.add_argument("--no-directed", action="store_true")
    parser.add_argument("--out", required=True)
    parser.add_argument("--labels", required=True)
    args = parser.parse_args()

    chosen = [kind for kind in KINDS if kind[0] in args.kinds.split(",")]
    if not chosen:
        sys.exit(f"gen_maps: no known kind in {args.kinds}")
    rng = random.Random(args.seed)
    entries = []
    if not args.no_directed:
        for label, complete, seeds, fails, storm in directed_maps(args.banks):
            gaps = [0 if storm else (k % 3) for k in range(len(fails))]
            entries.append((label, complete, seeds, fails, gaps))
    for index in range(args.count):
        name, make, _ = rng.choices(chosen, [weight for _, _, weight in chosen])[0]
        seeds, cells_by_bank = make(rng, args.banks)
        storm = rng.random() < 0.1
        fails, gaps = order_fails(rng, cells_by_bank, storm)
        entries.append((f"seeded_{name}_{index}", 1, seeds, fails, gaps))
        if (index + 1) % 2000 == 0:
            print(f"gen_maps: {index + 1} seeded maps generated", flush=True)

    with open(args.out, "w") as out, open(args.labels, "w") as labels:
        out.write(f"{args.banks}\n")
        for map_id, (label, complete, seeds, fails, gaps) in enumerate(entries):
            out.write(f"{map_id} {complete} {len(fails)}\n")
            out.write(" ".join(f"{rows} {cols}" for rows, cols in seeds) + "\n")
            for (bank, row, col), gap in zip(fails, gaps):
                out.write(f"{bank} {row} {col} {gap}\n")
            labels.write(f"{map_id} {label}\n")
    print(f"gen_maps: {len(entries)} maps written to {args.out}")


if __name__ == "__main__":
    main()
