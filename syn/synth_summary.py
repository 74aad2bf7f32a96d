#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# synth_summary.py : per-unit cells, flops and macros from synthesis
# -----------------------------------------------------------------------------
import json
import sys
from pathlib import Path

# Instances of each unit in the default build of dh_top
INSTANCES = {"dh_port": 8}

UNITS = ("dh_port", "dh_arb", "dh_tag", "dh_data", "dh_mshr", "dh_d2hreq", "dh_h2drx",
         "dh_snp", "dh_evict", "dh_csr")
HIERARCHY_HEADER = ["instance", "unit", "cells", "flops", "macros"]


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


def hierarchy(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0].split() != HIERARCHY_HEADER:
        raise ValueError(f"{path}: no hierarchy header")
    rows = []
    for line in lines[1:]:
        fields = line.split()
        if len(fields) != 5 or not all(field.isdigit() for field in fields[2:]):
            raise ValueError(f"{path}: cannot parse '{line}'")
        rows.append([fields[0], fields[1]] + [int(field) for field in fields[2:]])
    return rows


def print_hierarchy(top, rows):
    header = f"{'instance':<24} {'unit':<10} {'cells':>9} {'flops':>8} {'macros':>6}"
    print()
    print(f"{top} by instance")
    print(header)
    print("-" * len(header))
    for row in rows:
        print(f"{row[0]:<24} {row[1]:<10} {row[2]:>9} {row[3]:>8} {row[4]:>6}")
    print("-" * len(header))
    print(f"{'total':<24} {'':<10} {sum(row[2] for row in rows):>9} "
          f"{sum(row[3] for row in rows):>8} {sum(row[4] for row in rows):>6}")


def report_hierarchy(top, path):
    if not path.exists():
        print(f"{top}: no hierarchy report in {path}")
        return True
    try:
        rows = hierarchy(path)
    except ValueError as error:
        print(error)
        return True
    print_hierarchy(top, rows)

    failed = False
    present = {row[1] for row in rows}
    for unit in UNITS:
        if unit not in present:
            print(f"{top}: no instance of {unit}")
            failed = True
    for row in rows:
        if row[1] in UNITS and row[2] == 0:
            print(f"{top}: instance {row[0]} has no cells")
            failed = True
    return failed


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

    if "dh_top" in units:
        failed |= report_hierarchy("dh_top", build / "dh_top" / "hierarchy.txt")

    for row in rows:
        if row["latches"]:
            print(f"{row['unit']}: {row['latches']} latches")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
