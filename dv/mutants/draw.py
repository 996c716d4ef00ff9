#!/usr/bin/env python3
# =============================================================================
# draw.py : Draw mutant lines across the RTL units
# =============================================================================
"""Append mutants to table.tsv. Lines are drawn with shuf from a fixed random
source, half in control logic and half in datapath logic; each line's fault is
the first operator of the fixed list that applies to it. Rows already in the
table are kept; a second draw only adds rows."""

import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
HEADER = "id\tunit\tfile\tline\told\tnew\ttest\tcommit\n"

# Fixed operator list: (pattern, replacement), applied to the first match only
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
]

CONTROL = re.compile(r"valid|ready|state|count|full|empty|grant|credit|busy|kill|"
                     r"pending|last|done|free|stall|error|head|tail|pointer|ptr")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|input|output|"
                  r"assert|assume|cover|`|\$)|property|\$past|\$stable|\$rose|\$fell")


def nonblocking(code, position):
    """True where a '<=' is an assignment: outside parentheses and not in an assign."""
    if not code.startswith("<=", position):
        return False
    if code.lstrip().startswith("assign"):
        return False
    before = code[:position]
    return before.count("(") <= before.count(")")


def candidates(unit_dirs):
    rows = []
    for unit in unit_dirs:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert and "endif" in text:
                    in_assert = False
                    continue
                if in_assert or SKIP.search(text) or "(" not in text and "=" not in text:
                    continue
                code = text.split("//")[0]
                for pattern, new in OPERATORS:
                    match = next((m for m in re.finditer(pattern, code)
                                  if not nonblocking(code, m.start())), None)
                    if match:
                        mutated = code[:match.start()] + new + code[match.end():]
                        kind = "control" if CONTROL.search(code) else "data"
                        rel = path.relative_to(ROOT).as_posix()
                        rows.append((kind, unit, rel, number, code.strip(), mutated.strip()))
                        break
    return rows


def shuffled(rows, seed):
    text = "\n".join("\t".join(map(str, r)) for r in rows) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1048576"],
                            capture_output=True, check=True).stdout
    src_file = ROOT / "build" / "mutants" / "random_source"
    src_file.parent.mkdir(parents=True, exist_ok=True)
    src_file.write_bytes(source)
    out = subprocess.run(["shuf", f"--random-source={src_file}"], input=text,
                         capture_output=True, text=True, check=True).stdout
    return [line.split("\t") for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="opuwo-mutants")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--test", nargs="+", required=True,
                        help="unit=test pairs naming the test that must catch the unit's mutants")
    args = parser.parse_args()
    tests = dict(item.split("=", 1) for item in args.test)

    # Line numbers are recorded against the commit they were drawn from
    folders = [f"rtl/{unit}" for unit in args.units]
    if subprocess.run(["git", "diff", "--quiet", "HEAD", "--", *folders], cwd=ROOT).returncode:
        parser.error("commit the drawn units first, so the rows name their commit")
    commit = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True,
                            text=True, check=True).stdout.strip()

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing}
    # Ids of removed rows are never reused, so count on from the highest id
    next_id = max((int(r.split("\t")[0][1:]) for r in existing), default=0) + 1

    pool = shuffled(candidates(args.units), args.seed)
    picked = {"control": [], "data": []}
    for kind, unit, rel, number, old, new in pool:
        if (rel, number) in taken or len(picked[kind]) >= args.count // 2:
            continue
        picked[kind].append((unit, rel, number, old, new))

    with TABLE.open("a") as table:
        if not existing:
            table.write(HEADER)
        for unit, rel, number, old, new in picked["control"] + picked["data"]:
            table.write(f"M{next_id:02d}\t{unit}\t{rel}\t{number}\t{old}\t{new}\t{tests[unit]}"
                        f"\t{commit}\n")
            next_id += 1


if __name__ == "__main__":
    main()
