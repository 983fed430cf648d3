#!/usr/bin/env python3
"""Prepare a unit or glue netlist for OpenSTA."""

import re
import sys

MODULE = re.compile(r"module (\\\S+ |[A-Za-z_][\w$]*)\s*\(")
INSTANCE = re.compile(r"(\s*)(\\\S+ |[A-Za-z_][\w$]*)(\s*\S.*)$")
OVERRIDE = re.compile(r"^(\s*\S+) #\($")


def prefixed(unit, name):
    if name.startswith("\\"):
        return f"\\{unit}__{name[1:]}"
    return f"{unit}__{name}"


def main():
    if len(sys.argv) != 4:
        print("usage: sta_prefix.py UNIT NETLIST OUTPUT", file=sys.stderr)
        sys.exit(1)
    unit, source, target = sys.argv[1:]
    with open(source) as netlist:
        lines = netlist.read().splitlines(keepends=True)

    # Every module but the unit itself is renamed
    modules = set()
    for line in lines:
        match = MODULE.match(line)
        if match:
            modules.add(match.group(1))
    if unit not in modules:
        print(f"sta_prefix: no module {unit} in {source}", file=sys.stderr)
        sys.exit(1)
    modules.discard(unit)

    # The glue names every unit with its parameters, which OpenSTA cannot
    # read. The units are synthesized with their defaults, which emp_top does
    # not change, so we drop the parameter lists.
    kept = []
    overrides = 0
    skipping = False
    for line in lines:
        match = OVERRIDE.match(line)
        if match:
            kept.append(match.group(1) + "\n")
            skipping = True
            overrides += 1
        elif skipping:
            if line.lstrip().startswith(")"):
                kept[-1] = kept[-1].rstrip("\n") + line.lstrip()[1:]
                skipping = False
        else:
            kept.append(line)
    if skipping:
        print(f"sta_prefix: parameter list not closed in {source}", file=sys.stderr)
        sys.exit(1)

    renamed = 0
    with open(target, "w") as output:
        for line in kept:
            match = MODULE.match(line)
            if match and match.group(1) in modules:
                line = line.replace(match.group(1), prefixed(unit, match.group(1)), 1)
                renamed += 1
            else:
                match = INSTANCE.match(line)
                if match and match.group(2) in modules:
                    line = match.group(1) + prefixed(unit, match.group(2)) + match.group(3) + "\n"
            output.write(line)
    if renamed != len(modules):
        print(f"sta_prefix: renamed {renamed} of {len(modules)} modules", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
