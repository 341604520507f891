#!/usr/bin/env python3
"""Table of the generic counts that syn/area.sh left, beside each budget."""

import argparse
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--budgets", required=True)
    parser.add_argument("--lines", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--parts", nargs="*", default=[])
    args = parser.parse_args()

    budgets = {}
    for line in Path(args.budgets).read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields:
            budgets[fields[0]] = int(fields[1])

    status = 0
    total = 0
    print(f"{'unit':<22} {'cells':>9} {'flops':>8} {'macros':>6} {'budget':>9}")
    for name in args.units + ["total"] + args.parts:
        if name == "total":
            budget = budgets.get("total")
            over = budget is not None and total > budget
            print(f"{'total of the units':<22} {total:>9} {'':>8} {'':>6} "
                  f"{budget if budget else '':>9}{'  OVER' if over else ''}")
            status |= over
            continue
        fields = Path(args.lines, f"{name}.line").read_text().split()
        if len(fields) != 4 or not all(field.isdigit() for field in fields[1:]):
            print(f"{name:<22} FAILED: {' '.join(fields)}")
            status = 1
            continue
        cells, flops, macros = (int(field) for field in fields[1:])
        if name in args.units:
            total += cells
        budget = budgets.get(name)
        over = budget is not None and cells > budget
        status |= over
        print(f"{name:<22} {cells:>9} {flops:>8} {macros:>6} "
              f"{budget if budget else '':>9}{'  OVER' if over else ''}")
    return status


if __name__ == "__main__":
    sys.exit(main())
