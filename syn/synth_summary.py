#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# synth_summary.py : per-unit cells, flops and macros from synthesis
# -----------------------------------------------------------------------------
import json
import sys
from pathlib import Path

# Instances of each unit in the default build of dh_top
INSTANCES = {"dh_port": 8}


def design_stat(path):
    stat = json.loads(path.read_text())
    return stat["design"]


def count(cells, match):
    return sum(n for kind, n in cells.items() if match(kind))


def is_flop(kind):
    return "DFF" in kind


def is_latch(kind):
    return kind.startswith(("DHL", "DLL"))


def is_macro(kind):
    return kind.startswith(("fakeram", "fakeregfile"))


def main():
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    rows = []
    failed = False
    for unit in units:
        stat_path = build / unit / "stat.json"
        if not stat_path.exists():
            print(f"{unit}: no synthesis result in {stat_path}")
            failed = True
            continue
        design = design_stat(stat_path)
        cells = design["num_cells_by_type"]
        rows.append(
            {
                "unit": unit,
                "instances": INSTANCES.get(unit, 1),
                "cells": design["num_cells"],
                "flops": count(cells, is_flop),
                "latches": count(cells, is_latch),
                "macros": count(cells, is_macro),
                "area": design.get("area", 0.0),
            }
        )

    header = f"{'unit':<10} {'inst':>4} {'cells':>9} {'flops':>8} {'macros':>6} {'area um2':>11}"
    print(header)
    print("-" * len(header))
    total = {"cells": 0, "flops": 0, "macros": 0, "area": 0.0}
    for row in rows:
        print(
            f"{row['unit']:<10} {row['instances']:>4} {row['cells']:>9} {row['flops']:>8} "
            f"{row['macros']:>6} {row['area']:>11.1f}"
        )
        for key in total:
            total[key] += row[key] * row["instances"]
    print("-" * len(header))
    print(
        f"{'total':<10} {'':>4} {total['cells']:>9} {total['flops']:>8} "
        f"{total['macros']:>6} {total['area']:>11.1f}"
    )

    for row in rows:
        if row["latches"]:
            print(f"{row['unit']}: {row['latches']} latches")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
