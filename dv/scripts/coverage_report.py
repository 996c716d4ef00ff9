#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : Covergroup bins and hit counts from Verilator data
# =============================================================================

import argparse
import fnmatch
import pathlib
import re
import sys

LINE = re.compile(r"^C '(?P<fields>[^']*)' (?P<count>\d+)$")


# =============================================================================
# Data files
# =============================================================================

# Each point is a list of key and value pairs, keys after 0x01 and values
# after 0x02. Only covergroup bins are kept.
def read_points(path, totals):
    text = path.read_bytes().decode("latin-1")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.startswith("#"):
            continue
        match = LINE.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = {}
        for pair in match.group("fields").split("\x01")[1:]:
            key, separator, value = pair.partition("\x02")
            if not separator:
                raise ValueError(f"{path}:{number}: field without a value")
            fields[key] = value
        if not fields.get("page", "").startswith("v_covergroup"):
            continue
        if "h" not in fields:
            raise ValueError(f"{path}:{number}: covergroup point without a name")
        if "ignore" in fields.get("bin_type", ""):
            continue
        name = fields["h"]
        totals[name] = totals.get(name, 0) + int(match.group("count"))


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        pattern, _, reason = line.partition(" ")
        if not reason.strip():
            raise ValueError(f"{path}:{number}: exclusion {pattern} has no reason")
        rules.append((pattern, reason.strip()))
    return rules


# =============================================================================
# Report
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", type=pathlib.Path)
    parser.add_argument("data", nargs="+", type=pathlib.Path)
    arguments = parser.parse_args()

    totals = {}
    try:
        for path in arguments.data:
            read_points(path, totals)
        rules = read_exclusions(arguments.exclusions) if arguments.exclusions else []
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1
    if not totals:
        print("coverage: no covergroup bins in the data files")
        return 1

    excluded = {}
    missed = []
    width = max(len(name) for name in totals)
    print(f"{len(arguments.data)} data files, {len(totals)} bins\n")
    contradicted = []
    for name in sorted(totals):
        print(f"{name:{width}s} {totals[name]:10d}")
        reason = next((text for pattern, text in rules if fnmatch.fnmatchcase(name, pattern)), None)
        if reason and totals[name]:
            contradicted.append(name)
        elif reason:
            excluded[name] = reason
        elif not totals[name]:
            missed.append(name)

    unused = [pattern for pattern, _ in rules
              if not any(fnmatch.fnmatchcase(name, pattern) for name in totals)]
    hit = sum(1 for name, count in totals.items() if count and name not in contradicted)
    print(f"\nBins excluded as unreachable ({len(excluded)}):")
    for name, reason in excluded.items():
        print(f"  {name:{width}s} {reason}")
    print(f"\nBins not hit ({len(missed)}):")
    for name in missed:
        print(f"  {name}")
    for pattern in unused:
        print(f"exclusion {pattern} matches no bin")
    for name in contradicted:
        print(f"excluded bin {name} was hit {totals[name]} times")
    reachable = len(totals) - len(excluded) - len(contradicted)
    print(f"\ncoverage: {hit} of {reachable} reachable bins hit ({100.0 * hit / reachable:.1f} %), "
          f"{len(excluded)} excluded")
    return 1 if unused or contradicted else 0


if __name__ == "__main__":
    sys.exit(main())
