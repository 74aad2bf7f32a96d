#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pnr_summary.py : area, corner slacks and DRC count of routed units
# -----------------------------------------------------------------------------
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
SETUP_CORNER = "WC"
HOLD_CORNER = "BC"
# OpenSTA reports an unconstrained corner as a slack near 1e30
UNCONSTRAINED = 1e20

CORNER_LINE = re.compile(r"corner (\S+) +setup +(\S+) +hold +(\S+)$")
RESET_LINE = re.compile(r"reset (\S+) +recovery +(\S+) +removal +(\S+)$")


class RunError(Exception):
    pass


def read_json(path):
    if not path.exists():
        raise RunError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise RunError(f"cannot parse {path}: {error}") from error


def metric(metrics, path, key):
    if key not in metrics:
        raise RunError(f"{path}: no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise RunError(f"{path}: {key} is not a number ({value!r})")
    return value


def corner_slacks(path):
    if not path.exists():
        raise RunError(f"missing {path}")
    slacks = {}
    for line in path.read_text().splitlines():
        if not line.startswith("corner "):
            continue
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise RunError(f"{path}: cannot parse '{line}'")
        try:
            setup, hold = float(match[2]), float(match[3])
        except ValueError as error:
            raise RunError(f"{path}: cannot parse '{line}'") from error
        if not (abs(setup) < UNCONSTRAINED and abs(hold) < UNCONSTRAINED):
            raise RunError(f"{path}: corner {match[1]} has no constrained path")
        slacks[match[1]] = (setup, hold)
    for corner in (SETUP_CORNER, HOLD_CORNER):
        if corner not in slacks:
            raise RunError(f"{path}: no slacks for corner {corner}")
    return slacks


# Recovery and removal slacks by corner, None for a unit without reset pins
def reset_slacks(path):
    slacks = {}
    for line in path.read_text().splitlines():
        if not line.startswith("reset "):
            continue
        match = RESET_LINE.match(line.strip())
        if not match:
            raise RunError(f"{path}: cannot parse '{line}'")
        values = []
        for text in (match[2], match[3]):
            try:
                values.append(None if text == "none" else float(text))
            except ValueError as error:
                raise RunError(f"{path}: cannot parse '{line}'") from error
        slacks[match[1]] = tuple(values)
    for corner in (SETUP_CORNER, HOLD_CORNER):
        if corner not in slacks:
            raise RunError(f"{path}: no recovery and removal slacks for corner {corner}")
    return slacks


def drc_entries(path):
    if not path.exists():
        raise RunError(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def summarize(run):
    unit = run.name
    logs = run / "logs" / PLATFORM / unit / VARIANT
    reports = run / "reports" / PLATFORM / unit / VARIANT

    # Final report metrics
    final_path = logs / "6_report.json"
    final = read_json(final_path)
    row = {
        "unit": unit,
        "area": metric(final, final_path, "finish__design__instance__area"),
        "die": metric(final, final_path, "finish__design__die__area"),
        "utilization": 100.0 * metric(final, final_path, "finish__design__instance__utilization"),
    }

    # Corner slacks after extraction
    slacks = corner_slacks(run / "report.txt")
    row["setup"] = slacks[SETUP_CORNER][0]
    row["hold"] = slacks[HOLD_CORNER][1]
    row["corners"] = slacks
    resets = reset_slacks(run / "report.txt")
    row["recovery"] = resets[SETUP_CORNER][0]
    row["removal"] = resets[HOLD_CORNER][1]
    row["resets"] = resets

    # Detailed route violations
    route_path = logs / "5_2_route.json"
    drc = metric(read_json(route_path), route_path, "detailedroute__route__drc_errors")
    listed = drc_entries(reports / "5_route_drc.rpt")
    if listed != drc:
        raise RunError(f"{unit}: {route_path} counts {drc} DRC errors, the report lists {listed}")
    row["drc"] = drc
    return row


def violations(row):
    found = []
    for corner, (setup, hold) in sorted(row["corners"].items()):
        if setup < 0:
            found.append(f"{row['unit']}: setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            found.append(f"{row['unit']}: hold slack {hold:.1f} ps at {corner}")
    for corner, (recovery, removal) in sorted(row["resets"].items()):
        if recovery is not None and recovery < 0:
            found.append(f"{row['unit']}: recovery slack {recovery:.1f} ps at {corner}")
        if removal is not None and removal < 0:
            found.append(f"{row['unit']}: removal slack {removal:.1f} ps at {corner}")
    if row["drc"]:
        found.append(f"{row['unit']}: {row['drc']} DRC errors after detailed route")
    return found


def slack_text(slack):
    return "none" if slack is None else f"{slack:.1f}"


def main():
    runs = [Path(argument) for argument in sys.argv[1:]]
    if not runs:
        print("usage: pnr_summary.py RUN_FOLDER...")
        return 2

    rows = []
    problems = []
    for run in runs:
        try:
            rows.append(summarize(run))
        except RunError as error:
            problems.append(str(error))

    header = (f"{'unit':<10} {'area um2':>9} {'die um2':>9} {'util %':>6} "
              f"{'setup WC ps':>11} {'hold BC ps':>10} {'recovery WC ps':>14} "
              f"{'removal BC ps':>13} {'DRC':>5}")
    print(header)
    print("-" * len(header))
    for row in rows:
        print(f"{row['unit']:<10} {row['area']:>9.1f} {row['die']:>9.1f} {row['utilization']:>6.1f} "
              f"{row['setup']:>11.1f} {row['hold']:>10.1f} {slack_text(row['recovery']):>14} "
              f"{slack_text(row['removal']):>13} {row['drc']:>5}")
        problems.extend(violations(row))

    for problem in problems:
        print(problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
