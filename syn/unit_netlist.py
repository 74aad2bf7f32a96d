#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# unit_netlist.py : one unit's netlist out of the whole-design synthesis
# -----------------------------------------------------------------------------
import re
import sys
from pathlib import Path


def main():
    top_dir, unit, target = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    parts = top_dir / "parts"
    manifest = parts / "manifest.txt"
    if not manifest.exists():
        print(f"unit_netlist: no whole-design synthesis in {top_dir}")
        return 1

    # The first instance of the unit, which has the unit's default parameters
    part = None
    for line in manifest.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 4 and fields[2] == unit:
            part = fields[0]
            module = fields[3].strip("{}")
            break
    if part is None:
        print(f"unit_netlist: {unit} is not a kept unit of the whole design")
        return 1

    netlist = parts / f"{part}.v"
    if not netlist.exists():
        print(f"unit_netlist: no mapped netlist {netlist}")
        return 1
    text = netlist.read_text()
    header = re.compile(r"^module \\" + re.escape(module) + r" \(", re.MULTILINE)
    found = header.findall(text)
    modules = re.findall(r"^module ", text, re.MULTILINE)
    if len(found) != 1 or len(modules) != 1:
        print(f"unit_netlist: {netlist} does not hold {module} alone")
        return 1
    target.write_text(header.sub(f"module {unit}(", text))
    print(f"unit_netlist: {module} of {netlist} written as {unit} to {target}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
