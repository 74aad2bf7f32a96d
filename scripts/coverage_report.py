#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# coverage_report.py : per-unit code coverage and covergroup bins
# -----------------------------------------------------------------------------
import argparse
import re
import sys
from collections import defaultdict

UNITS = ["dh_port", "dh_arb", "dh_tag", "dh_data", "dh_mshr", "dh_d2hreq", "dh_h2drx",
         "dh_snp", "dh_evict", "dh_amo", "dh_csr"]
TARGET = 90.0
EXCLUDE = "dv/coverage/exclude.txt"
UNREACHED = "dv/coverage/unreached.txt"


# =============================================================================
# Database
# =============================================================================
def read_points(path):
    points = []
    with open(path) as dat:
        for number, text in enumerate(dat, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                sys.exit(f"{path}:{number}: line not understood")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            points.append((fields, int(match.group(2))))
    return points


def read_list(path, columns):
    rows = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            parts = text.split(None, columns - 1)
            if len(parts) < columns:
                sys.exit(f"{path}:{number}: a reason is required")
            rows.append(parts)
    return rows


# =============================================================================
# Code coverage
# =============================================================================
def unit_of(hier):
    parts = hier.split(".")
    if "u_dut" not in parts:
        return "packages"
    if "u_amo" in parts:
        return "dh_amo"
    for part in parts[parts.index("u_dut") + 1:]:
        if part.startswith("u_"):
            name = "dh_" + part[2:]
            return name if name in UNITS else "dh_top"
    return "dh_top"


def source_lines(fields):
    lines = []
    for span in fields.get("S", fields["l"]).split(","):
        low, _, high = span.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def excluded(rows, path, line):
    for file_name, span, _ in rows:
        low, _, high = span.partition("-")
        if path.endswith(file_name) and int(low) <= line <= int(high or low):
            return True
    return False


def code_coverage(points, exclusions):
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        page = fields.get("page", "")
        path = fields.get("f", "")
        if not page.startswith(("v_line", "v_branch")) or "rtl/" not in path:
            continue
        if excluded(exclusions, path, int(fields["l"])):
            continue
        unit = unit_of(fields.get("h", ""))
        for line in source_lines(fields):
            lines[unit][(path, line)] += count
        if fields.get("o", "block") != "block" or page.startswith("v_branch"):
            branches[unit][(path, fields["l"], fields.get("n"), fields.get("o"))] += count
    return lines, branches


def percent(table):
    hit = sum(1 for count in table.values() if count > 0)
    return hit, len(table), 100.0 * hit / len(table) if table else 0.0


# =============================================================================
# Report
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("database")
    parser.add_argument("--missed", help="write the lines and branches not reached to this file")
    args = parser.parse_args()

    points = read_points(args.database)
    lines, branches = code_coverage(points, read_list(EXCLUDE, 3))
    failed = False

    print(f"{'unit':<12}{'lines':>16}{'':>9}{'branches':>16}{'':>9}")
    for unit in UNITS + sorted(set(lines) - set(UNITS)):
        line_hit, line_all, line_pct = percent(lines[unit])
        branch_hit, branch_all, branch_pct = percent(branches[unit])
        below = unit in UNITS and (line_pct < TARGET or branch_pct < TARGET)
        note = "  below target" if below else ("" if unit in UNITS else "  (not a unit)")
        print(f"{unit:<12}{line_hit:>8}/{line_all:<7}{line_pct:6.1f}%  "
              f"{branch_hit:>8}/{branch_all:<7}{branch_pct:6.1f}%{note}")
        if unit in UNITS and (line_all == 0 or branch_all == 0):
            print(f"{unit}: no coverage points found")
            failed = True
        failed |= below

    if args.missed:
        with open(args.missed, "w") as missed:
            for unit in sorted(lines):
                for (path, line), count in sorted(lines[unit].items()):
                    if count == 0:
                        missed.write(f"{unit} line {path}:{line}\n")
                for (path, line, column, kind), count in sorted(branches[unit].items()):
                    if count == 0:
                        missed.write(f"{unit} branch {path}:{line}:{column} {kind}\n")

    # covergroup bins, summed over builds and instances
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "covergroup":
            bins[fields["h"].replace("__vlAnonCG_", "")] += count
    reasons = {name: reason for name, reason in read_list(UNREACHED, 2)}
    zero = 0
    print()
    for name in sorted(bins):
        state = ""
        if bins[name] == 0:
            state = f"  unreached: {reasons[name]}" if name in reasons else "  ZERO"
            zero += name not in reasons
        print(f"{name:<60}{bins[name]:>10}{state}")
    hit = sum(1 for count in bins.values() if count > 0)
    print(f"\n{len(bins)} bins, {hit} hit, {len(bins) - hit} zero "
          f"({len(bins) - hit - zero} listed as unreached)")
    if not bins:
        print("no covergroup bins found")
        failed = True
    failed |= zero > 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
