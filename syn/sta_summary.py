#!/usr/bin/env python3
"""Summary of the whole-top timing report of syn/sta_top.tcl."""

import re
import sys

PATH = r"(-?[\d.]+) (\d+) (\S+) (\S+) (\S+) (\S+) (\S+)"
PATTERNS = {
    "unit": re.compile(r"unit (\S+) (\d+) (\d+) (\d+)$"),
    "total": re.compile(r"(cells|macros|flops|failing) (\d+)$"),
    "slack": re.compile(r"(wns|tns) (-?[\d.]+)$"),
    "path": re.compile(r"path " + PATH + "$"),
    "route": re.compile(r"route (\d+) " + PATH + "$"),
    "internal": re.compile(r"internal (\S+) " + PATH + "$"),
    "cross": re.compile(r"cross (\S+) " + PATH + "$"),
    "through": re.compile(r"through (\S+) " + PATH + "$"),
    "check": re.compile(r"check (clean|problems)$"),
    "end": re.compile(r"end$"),
}


def fail(message):
    print(f"sta_summary: {message}", file=sys.stderr)
    sys.exit(1)


def path_row(match, first):
    slack, levels, start_unit, start, end_unit, end, route = match.groups()[first:]
    return f"| {slack} | {levels} | {start_unit} | `{start}` | {end_unit} | `{end}` | {route} |"


def main():
    if len(sys.argv) != 3:
        fail("usage: sta_summary.py REPORT 'UNITS'")
    units = sys.argv[2].split()
    try:
        lines = open(sys.argv[1]).read().splitlines()
    except OSError as error:
        fail(str(error))

    found = {key: [] for key in PATTERNS}
    for number, line in enumerate(lines, 1):
        for key, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                found[key].append(match)
                break
        else:
            fail(f"line {number} not understood: {line}")

    totals = {m.group(1): int(m.group(2)) for m in found["total"]}
    slacks = {m.group(1): float(m.group(2)) for m in found["slack"]}
    for key in ("cells", "macros", "flops", "failing"):
        if key not in totals:
            fail(f"no {key} line")
    for key in ("wns", "tns"):
        if key not in slacks:
            fail(f"no {key} line")
    if not found["through"]:
        fail("no watched handshake")
    if len(found["check"]) != 1:
        fail("no setup check line")
    if len(found["end"]) != 1:
        fail("report is not complete")
    if len(found["path"]) != 10:
        fail(f"{len(found['path'])} worst paths instead of 10")
    unit_rows = {m.group(1): m for m in found["unit"]}
    internal = {m.group(1): m for m in found["internal"]}
    for unit in units:
        if unit not in unit_rows:
            fail(f"no cell count for {unit}")
        if unit not in internal:
            fail(f"no internal path for {unit}")
    cross = {m.group(1): m for m in found["cross"]}
    for source in units + ["inputs"]:
        if source not in cross:
            fail(f"no path leaving {source}")
    routed = sum(int(m.group(1)) for m in found["route"])
    if routed != totals["failing"]:
        fail(f"{routed} failing endpoints in routes, {totals['failing']} in total")

    print(f"Cells {totals['cells']:,}, RAM macros {totals['macros']:,}, "
          f"flops {totals['flops']:,}")
    print(f"WNS {slacks['wns']:+,.1f} ps, TNS {slacks['tns']:,.1f} ps, "
          f"{totals['failing']:,} failing endpoints")
    if found["check"][0].group(1) == "clean":
        print("Setup check: no unclocked flop, loop or unconstrained endpoint")
    else:
        print("Setup check: problems found, listed in the OpenSTA log")

    header = ("| Slack (ps) | Levels | Start unit | Start pin | End unit | End pin | Route |\n"
              "| ---: | ---: | --- | --- | --- | --- | --- |")
    print("\nTen worst paths\n")
    print(header)
    for match in found["path"]:
        print(path_row(match, 0))

    print("\nFailing endpoints by route (worst path of each route)\n")
    print("| Endpoints | " + header.split("\n")[0][2:])
    print("| ---: | " + header.split("\n")[1][2:])
    for match in found["route"]:
        print(f"| {match.group(1)} " + path_row(match, 1))

    print("\nWorst path leaving each unit, and from the top's inputs\n")
    print("| From | " + header.split("\n")[0][2:])
    print("| --- | " + header.split("\n")[1][2:])
    for source in units + ["inputs"]:
        print(f"| {source} " + path_row(cross[source], 1))

    print("\nWorst path through each watched handshake\n")
    print("| Through | " + header.split("\n")[0][2:])
    print("| --- | " + header.split("\n")[1][2:])
    for match in found["through"]:
        print(f"| `{match.group(1)}` " + path_row(match, 1))

    print("\nUnits\n")
    print("| Unit | Cells | RAM macros | Flops | Worst internal (ps) | Levels |")
    print("| --- | ---: | ---: | ---: | ---: | ---: |")
    for unit in units:
        row = unit_rows[unit]
        path = internal[unit]
        print(f"| {unit} | {int(row.group(2)):,} | {int(row.group(3)):,} | "
              f"{int(row.group(4)):,} | {float(path.group(2)):+,.1f} | {path.group(3)} |")
    if "emp_top" in unit_rows:
        row = unit_rows["emp_top"]
        print(f"| emp_top (reset synchronizer) | {int(row.group(2)):,} | "
              f"{int(row.group(3)):,} | {int(row.group(4)):,} | | |")


if __name__ == "__main__":
    main()
