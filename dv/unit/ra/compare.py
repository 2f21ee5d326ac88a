#!/usr/bin/env python3
"""Compare analyzer verdicts with the exhaustive solver."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "ra"))
import solver  # noqa: E402

VERDICT_NOT_ANALYZED = 0
VERDICT_REPAIRABLE = 2
VERDICT_UNREPAIRABLE = 3
TARGET = 0.995
STORE_ENTRIES = 64
ALL_SPARES = solver.SPARE_ROWS + solver.SPARE_COLS


def read_results(path):
    results = {}
    with open(path) as handle:
        for line in handle:
            fields = [int(token) for token in line.split()]
            map_id, bank, verdict, complete, early, rows = fields[:6]
            row_addrs = fields[6 : 6 + rows]
            cols = fields[6 + rows]
            col_addrs = fields[7 + rows : 7 + rows + cols]
            peak, nodes, budget_hit = fields[7 + rows + cols : 10 + rows + cols]
            results[(map_id, bank)] = (verdict, complete, early, row_addrs, col_addrs, peak, nodes,
                                       budget_hit)
    return results


def read_expected(path):
    expected = {}
    with open(path) as handle:
        for line in handle:
            map_id, bank, ok, cost = (int(token) for token in line.split())
            expected[(map_id, bank)] = (ok == 1, cost)
    return expected


class Kind:
    def __init__(self):
        self.maps = 0
        self.matched = 0
        self.false_repairable = 0
        self.faulty_banks = 0
        self.seeded_banks = 0
        self.all_spares = 0
        self.store_full = 0
        self.budget_banks = 0
        self.budget_repairable = 0
        self.budget_short = 0
        self.max_nodes = 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--maps", required=True)
    parser.add_argument("--labels", required=True)
    parser.add_argument("--expected", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--budget", action="store_true",
                        help="the bench ran with a small node budget")
    args = parser.parse_args()

    labels = {}
    with open(args.labels) as handle:
        for line in handle:
            map_id, label = line.split()
            labels[int(map_id)] = label
    expected = read_expected(args.expected)
    results = read_results(args.results)

    passed = failed = 0
    directed_failed = 0
    seeded = seeded_match = 0
    false_repairable = 0
    minimal = repairable_banks = 0
    kinds = {}
    for map_id, complete, seeds, fails in solver.read_maps(args.maps):
        label = labels[map_id]
        is_seeded = label.startswith("seeded")
        kind = kinds.setdefault(label.split("_")[1], Kind()) if is_seeded else None
        cells = {}
        for bank, row, col in fails:
            cells.setdefault(bank, set()).add((row, col))
        problems = []
        map_false = 0
        map_short = 0
        for bank, seed in enumerate(seeds):
            if (map_id, bank) not in results:
                problems.append(f"bank {bank}: no result")
                continue
            verdict, bank_complete, early, rows, cols, peak, nodes, budget_hit = \
                results[(map_id, bank)]
            ok, cost = expected[(map_id, bank)]
            free_rows, free_cols = solver.free_spares(seed)
            bank_cells = cells.get(bank, set())
            if kind and bank_cells:
                kind.faulty_banks += 1
                kind.seeded_banks += seed != (0, 0)
                kind.all_spares += ok and cost == ALL_SPARES and free_rows + free_cols == ALL_SPARES
                kind.store_full += peak == STORE_ENTRIES
                kind.max_nodes = max(kind.max_nodes, nodes)
                kind.budget_banks += budget_hit
            if early and ok:
                problems.append(f"bank {bank}: reported unrepairable early, solver covers it")
            if complete:
                if verdict == VERDICT_REPAIRABLE:
                    if not ok:
                        map_false += 1
                        problems.append(f"bank {bank}: REPAIRABLE, solver says unrepairable")
                    elif not solver.check_cover(bank_cells, rows, cols, free_rows, free_cols):
                        map_false += 1
                        problems.append(f"bank {bank}: REPAIRABLE without a valid cover "
                                        f"(rows {rows}, cols {cols})")
                    else:
                        repairable_banks += 1
                        minimal += len(rows) + len(cols) == cost
                        if kind and budget_hit:
                            kind.budget_repairable += 1
                        if not is_seeded and len(rows) + len(cols) != cost:
                            problems.append(f"bank {bank}: cover of {len(rows) + len(cols)} "
                                            f"lines, the minimum is {cost}")
                elif verdict == VERDICT_UNREPAIRABLE:
                    if ok and args.budget and budget_hit:
                        map_short += 1
                    elif ok:
                        problems.append(f"bank {bank}: UNREPAIRABLE, solver covers it with {cost}")
                else:
                    problems.append(f"bank {bank}: verdict {verdict} after a complete test")
            else:
                if verdict == VERDICT_UNREPAIRABLE and ok:
                    problems.append(f"bank {bank}: unrepairable after an abort, solver covers it")
                elif verdict not in (VERDICT_NOT_ANALYZED, VERDICT_UNREPAIRABLE):
                    problems.append(f"bank {bank}: verdict {verdict} after an incomplete test")
                if bank_complete:
                    problems.append(f"bank {bank}: complete bit set after an incomplete test")
        false_repairable += map_false
        if kind:
            seeded += 1
            seeded_match += not problems and not map_short
            kind.maps += 1
            kind.matched += not problems and not map_short
            kind.false_repairable += map_false
            kind.budget_short += map_short
        if problems:
            failed += 1
            directed_failed += not is_seeded
            print(f"compare: map {map_id} ({label}) MISMATCH: " + "; ".join(problems[:4]))
        else:
            passed += 1
            if not is_seeded:
                print(f"compare: map {map_id} ({label}) matches the solver")

    # Report each kind of seeded map
    for name in sorted(kinds):
        kind = kinds[name]
        rate = 100.0 * kind.matched / kind.maps if kind.maps else 0.0
        print(f"compare: kind {name}: {kind.matched} of {kind.maps} maps match "
              f"({rate:.2f}%), {kind.false_repairable} repairable against the solver")
        detail = [f"{kind.faulty_banks} faulty banks"]
        if kind.seeded_banks:
            detail.append(f"{kind.seeded_banks} with spares already in use")
        if kind.all_spares:
            detail.append(f"{kind.all_spares} need exactly all {solver.SPARE_ROWS} spare rows and "
                          f"{solver.SPARE_COLS} spare columns")
        if kind.store_full:
            detail.append(f"{kind.store_full} fill the {STORE_ENTRIES}-entry store")
        detail.append(f"at most {kind.max_nodes} allocator nodes a bank")
        if kind.budget_banks:
            detail.append(f"node budget reached on {kind.budget_banks} banks, "
                          f"{kind.budget_repairable} of them repairable with a solver-checked "
                          f"cover, {kind.budget_short} unrepairable where the solver covers")
        print(f"compare: kind {name}: " + ", ".join(detail))

    rate = seeded_match / seeded if seeded else 0.0
    print(f"compare: {seeded_match} of {seeded} seeded maps match the solver ({100.0 * rate:.2f}%)")
    print(f"compare: repairable with a cover the solver rejects: {false_repairable}")
    if repairable_banks:
        print(f"compare: minimum covers on {minimal} of {repairable_banks} repairable banks")
    ok = seeded > 0 and rate >= TARGET and false_repairable == 0

    # A small budget may cost covers, but never a repairable verdict without one
    if args.budget:
        reached = sum(kind.budget_banks for kind in kinds.values())
        short = sum(kind.budget_short for kind in kinds.values())
        print(f"compare: node budget reached on {reached} banks, {short} of them unrepairable "
              f"only because it ran out")
        ok = seeded > 0 and false_repairable == 0 and failed == 0 and reached > 0
        if reached == 0:
            print("compare: the budget run never reached the node budget")
    if directed_failed:
        ok = False
        print(f"compare: {directed_failed} directed maps fail")
    print(f"{passed} passed, {failed} failed")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
