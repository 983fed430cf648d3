#!/usr/bin/env python3
"""Prefix the submodules of a unit netlist with the unit name."""

import re
import sys

MODULE = re.compile(r"module (\\\S+ |[A-Za-z_][\w$]*)\s*\(")
INSTANCE = re.compile(r"(\s*)(\\\S+ |[A-Za-z_][\w$]*)(\s*\S.*)$")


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

    renamed = 0
    with open(target, "w") as output:
        for line in lines:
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
