#!/usr/bin/env python3
# =============================================================================
# layout_table.py : Layout results of every unit run, as one table
# =============================================================================
"""Reads final_summary.txt of every unit under the layout build folder and
prints the rows of the layout table of the implementation document. A summary
without one of its lines, or with a line it cannot parse, fails the run."""

import pathlib
import re
import sys

PATTERNS = {
    "cells": re.compile(r"^cells\s+(\d+) standard cells, ([\d.]+) um2$"),
    "macros": re.compile(r"^macros\s+(\d+) macros, ([\d.]+) um2$"),
    "util": re.compile(r"^util\s+([\d.]+) percent of a ([\d.]+) um2 core$"),
    "drc": re.compile(r"^drc\s+(\d+) router violations$"),
}
TIMING = re.compile(r"^final\s+(WC|BC)\s+(setup|hold)\s+slack\s+(-?[\d.]+) ps\s+depth")


def parse(path):
    found = {}
    for line in path.read_text().splitlines():
        if line.startswith("design"):
            continue
        if line.startswith("Startpoint"):
            break
        timing = TIMING.match(line)
        if timing:
            found[f"{timing[1]} {timing[2]}"] = float(timing[3])
            continue
        for key, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                found[key] = match.groups()
                break
        else:
            if line.strip():
                sys.exit(f"layout_table: {path}: cannot parse '{line}'")
    missing = [key for key in [*PATTERNS, "WC setup", "WC hold", "BC setup", "BC hold"]
               if key not in found]
    if missing:
        sys.exit(f"layout_table: {path}: no {', '.join(missing)}")
    return found


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/syn")
    summaries = sorted(build.glob("*_layout/final_summary.txt"))
    if not summaries:
        sys.exit(f"layout_table: no final_summary.txt under {build}")
    columns = ["Unit", "Cells", "Util", "DRC", "WC setup", "WC hold", "BC setup", "BC hold"]
    rows = []
    for path in summaries:
        result = parse(path)
        rows.append([path.parent.name.removesuffix("_layout"),
                     f"{int(result['cells'][0]):,}",
                     f"{float(result['util'][0]):.1f} %",
                     result["drc"][0],
                     *(f"{result[key]:+,.1f} ps" for key in columns[4:])])
    widths = [max(len(str(row[i])) for row in [columns, *rows]) for i in range(len(columns))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(name.ljust(width) for name, width in zip(columns, widths)))
    print(rule)
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    print(rule)


if __name__ == "__main__":
    main()
