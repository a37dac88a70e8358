#!/usr/bin/env python3
"""Cell count per unit from the hierarchy table of the Yosys synthesis report.

Hierarchical synthesis keeps most submodules apart. A kept module is named
after its instance path (module$vgv_top.u_unit...), and the table lists the
local count of each, so every entry is charged to the unit of the first
instance below the top. Modules with interface ports are flattened into the
top, and their glue is printed as its own row.
"""
import re
import sys


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_cells.py synth_stat.txt")
    lines = open(sys.argv[1]).read().splitlines()
    try:
        start = lines.index("=== design hierarchy ===")
    except ValueError:
        sys.exit("unit_cells.py: no design hierarchy section in the report")

    total = None
    units = {}
    entry = re.compile(r"^\s+(\d+)\s+\S+\s+\S+\$vgv_top\.(u_\w+)\S*$")
    for line in lines[start + 1:]:
        if line.startswith("   Chip area") or line.strip().endswith("- wires"):
            break
        match = entry.match(line)
        if match:
            count, unit = int(match.group(1)), match.group(2)
            units[unit] = units.get(unit, 0) + count
        elif total is None and re.match(r"^\s+(\d+)\s+\S+\svgv_top$", line):
            total = int(line.split()[0])
    if total is None or not units:
        sys.exit("unit_cells.py: hierarchy table not understood")

    glue = total - sum(units.values())
    width = max(len(u) for u in units) + 2
    print(f"{'unit':<{width}}{'cells':>9}")
    for unit, count in sorted(units.items(), key=lambda item: -item[1]):
        print(f"{unit:<{width}}{count:>9}")
    print(f"{'top glue':<{width}}{glue:>9}")
    print(f"{'total':<{width}}{total:>9}")


if __name__ == "__main__":
    main()
