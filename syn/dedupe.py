#!/usr/bin/env python3
# =============================================================================
# dedupe.py : Finds identical modules in an RTLIL design
# =============================================================================

import hashlib
import re
import sys

# Auto names carry a global counter, so each copy of a module gets different
# numbers. They are renumbered in order of appearance before modules are compared.
AUTO_NAME = re.compile(r"\$[^\s$]*\$[^\s]*")
CELL_LINE = re.compile(r"^(\s*cell )(\S+)( .*)$")


def read_modules(path):
    modules = {}
    name = None
    body = []
    with open(path) as source:
        for line in source:
            if line.startswith("module "):
                name = line.split()[1]
                body = []
            elif name is not None and line.rstrip("\n") == "end":
                modules[name] = body
                name = None
            elif name is not None:
                body.append(line.rstrip("\n"))
    return modules


def children(body, modules):
    found = []
    for line in body:
        match = CELL_LINE.match(line)
        if match and match.group(2) in modules:
            found.append(match.group(2))
    return found


def signature(body, representative):
    numbers = {}

    def renumber(match):
        token = match.group(0)
        if token not in numbers:
            numbers[token] = "$n%d" % len(numbers)
        return numbers[token]

    digest = hashlib.sha256()
    for line in body:
        match = CELL_LINE.match(line)
        if match and match.group(2) in representative:
            line = match.group(1) + representative[match.group(2)] + match.group(3)
        digest.update(AUTO_NAME.sub(renumber, line).encode())
        digest.update(b"\n")
    return digest.hexdigest()


def main():
    modules = read_modules(sys.argv[1])

    # Children first
    order = []
    state = {}

    def visit(name):
        stack = [(name, iter(children(modules[name], modules)))]
        state[name] = 1
        while stack:
            current, pending = stack[-1]
            child = next(pending, None)
            if child is None:
                stack.pop()
                order.append(current)
            elif child not in state:
                state[child] = 1
                stack.append((child, iter(children(modules[child], modules))))

    for name in sorted(modules):
        if name not in state:
            visit(name)

    # Group by signature
    representative = {}
    first = {}
    for name in order:
        key = signature(modules[name], representative)
        first.setdefault(key, name)
        representative[name] = first[key]

    # Pairs for chtype -map, names without the leading backslash
    for name in order:
        if representative[name] != name:
            print(name[1:], representative[name][1:])


if __name__ == "__main__":
    main()
