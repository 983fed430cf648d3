#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL over the unit and top-level tests."""

import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.environ.get("BUILD", "build/coverage")
RUNFLAGS = os.environ.get("RUNFLAGS", "")
JOBS = int(os.environ.get("JOBS", os.cpu_count()))
TARGET = 90.0
RTL_DIRS = ("rtl/units/", "rtl/common/")
COVER_FILE = "dv/checkers/emp_cover.sv"
EXCLUSIONS = "dv/coverage/exclusions.txt"
KNOWN_FAILING = "dv/known_failing.txt"
SLOW_BUILDS = ("top", "red", "red_domains")
LONG_RUNS = ("top-stress_long_s1", "top-stress_long_s2", "top-stress_long_s3", "top-isolation", "top-fairness",
             "top-fairness_mixed", "top-wr_slow", "top-util_one_queue", "top-fault_order", "top-util")
GAPS_SHOWN = 12

# Testbench code gets no coverage points, because they only slow the build.
# The top level still has thousands of points, and GCC takes over ten minutes
# on one setup function that registers them all, so we split it.
VLT = f"{BUILD}/coverage.vlt"
VLT_TEXT = "`verilator_config\n" + "".join(
    f'coverage_off -file "{pattern}"\n' for pattern in ("dv/tb/*", "dv/unit/*", "dv/checkers/*_chk.sv", "syn/*"))
SIMFLAGS = os.environ.get("SIMFLAGS", "") + f" --coverage-line --coverage-user --output-split-cfuncs 1000 {VLT}"

errors = []


def binary_of(test):
    return f"{BUILD}/top/Vtb_top" if test.startswith("top-") else f"{BUILD}/unit/{test[5:]}/Vtb"


def build(binary):
    name = binary.split("/")[-2]
    args = ["make", "--no-print-directory", "-s", f"BUILD={BUILD}", f"SIMFLAGS={SIMFLAGS}", binary]
    with open(os.path.join(ROOT, BUILD, "logs", f"build-{name}.log"), "w") as out:
        if subprocess.run(args, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT).returncode != 0:
            errors.append(f"build failed: {binary}")
            return False
    return True


# Binaries run directly, not through make, so that a source edited during the
# run cannot start several rebuilds of one binary at once
def run(test, built):
    if not built:
        return test, False
    name = test.split("-", 1)[1]
    data = os.path.join(ROOT, BUILD, "data", f"{test}.dat")
    if test.startswith("top-"):
        command = f"cd {BUILD}/top && ./Vtb_top +TEST={name} {RUNFLAGS}"
    else:
        command = f"cd {BUILD}/unit/{name} && ./Vtb {RUNFLAGS} $(cat {ROOT}/dv/unit/{name}/run.args 2>/dev/null)"
    log = os.path.join(ROOT, BUILD, "logs", f"{test}.log")
    with open(log, "w") as out:
        subprocess.run(f"{command} +verilator+coverage+file+{data}", shell=True, cwd=ROOT, stdout=out,
                       stderr=subprocess.STDOUT)
    with open(log, errors="replace") as text:
        passed = any(line.startswith("TEST PASSED") for line in text)
    return test, passed and os.path.exists(data)


def run_tests(tests):
    stamp = os.path.join(ROOT, BUILD, "flags")
    if not os.path.exists(stamp) or open(stamp).read() != SIMFLAGS + VLT_TEXT:
        for folder in ("unit", "top"):
            shutil.rmtree(os.path.join(ROOT, BUILD, folder), ignore_errors=True)
    for folder in ("logs", "data", "unit", "top"):
        os.makedirs(os.path.join(ROOT, BUILD, folder), exist_ok=True)
    for old in os.listdir(os.path.join(ROOT, BUILD, "data")):
        os.remove(os.path.join(ROOT, BUILD, "data", old))
    with open(os.path.join(ROOT, VLT), "w") as config:
        config.write(VLT_TEXT)
    with open(stamp, "w") as text:
        text.write(SIMFLAGS + VLT_TEXT)

    # Each test starts as soon as its binary is built. The top-level tests all
    # become ready at once, and the longest go first so that none of them
    # starts late and holds up the end of the run.
    binaries = sorted({binary_of(test) for test in tests}, key=lambda b: (b.split("/")[-2] not in SLOW_BUILDS, b))
    order = sorted(tests, key=lambda test: LONG_RUNS.index(test) if test in LONG_RUNS else len(LONG_RUNS))
    pending = []

    def start(binary, future):
        pending.extend(runs.submit(run, test, future.result()) for test in order if binary_of(test) == binary)

    with ThreadPoolExecutor(JOBS) as runs:
        with ThreadPoolExecutor(JOBS) as builds:
            for binary in binaries:
                builds.submit(build, binary).add_done_callback(lambda future, binary=binary: start(binary, future))
        results = [future.result() for future in pending]

    with open(os.path.join(ROOT, KNOWN_FAILING)) as text:
        known = {line.split()[0] for line in text if line.strip() and not line.startswith("#")}
    for test, passed in results:
        if not passed:
            print(f"FAIL  {test} (see {BUILD}/logs/{test}.log)")
            if test not in known:
                errors.append(f"test failed: {test}")


def coverage_tool(*args):
    result = subprocess.run(["verilator_coverage", *args], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"verilator_coverage {args[0]} failed:\n{result.stdout}{result.stderr}")
    return result.stdout


# Summary by point type; every line of it must be known
SUMMARY_LINE = re.compile(r"\s+(\w+)\s+:\s+[\d.]+%\s+\(\s*(\d+)/\s*(\d+)\)$")
SUMMARY_SKIP = re.compile(r"(Coverage Summary:|Annotation Summary:|\s+lines with all attached points covered\s+:.*"
                          r"|See lines with '%00' in .*)$")


def parse_summary(text):
    totals = {}
    for line in text.splitlines():
        match = SUMMARY_LINE.match(line)
        if match:
            totals[match[1]] = int(match[3])
        elif not SUMMARY_SKIP.match(line):
            sys.exit(f"unparsed verilator_coverage output: {line!r}")
    return totals


# Data file: a header, then C '<key 002 value 001 ...>' count
def parse_data(path):
    points = []
    with open(path) as text:
        for number, line in enumerate(text, 1):
            if line.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage record")
            fields = dict(item.split("\2", 1) for item in match[1].split("\1") if item)
            points.append((fields, int(match[2])))
    return points


def line_set(text):
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions():
    rules = []
    with open(os.path.join(ROOT, EXCLUSIONS)) as text:
        for number, line in enumerate(text, 1):
            if not line.strip() or line.startswith("#"):
                continue
            match = re.match(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$", line.strip())
            if not match:
                sys.exit(f"{EXCLUSIONS}:{number}: expected file, line range and reason")
            rules.append([match[1], int(match[2]), int(match[3] or match[2]), 0])
    return rules


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    return "common" if path.startswith("rtl/common/") else "_".join(stem.split("_")[:2])


def report():
    data = sorted(os.path.join(BUILD, "data", name) for name in os.listdir(os.path.join(ROOT, BUILD, "data")))
    if not data:
        sys.exit("no coverage data")
    merged = f"{BUILD}/coverage.dat"
    coverage_tool("--write", merged, *data)
    summary = parse_summary(coverage_tool("--annotate", f"{BUILD}/annotated", "--annotate-min", "1", merged))
    points = parse_data(os.path.join(ROOT, merged))
    for kind in ("line", "branch", "user"):
        records = sum(1 for fields, _ in points if fields.get("t") == kind)
        if summary.get(kind, 0) != records:
            sys.exit(f"{records} {kind} records in {merged} against {summary.get(kind, 0)} in its summary")

    # One point per source location, summed over instances and tests
    counts = defaultdict(int)
    for fields, count in points:
        counts[(fields.get("f", ""), fields.get("t"), fields.get("l"), fields.get("n"), fields.get("o"),
                fields.get("S") or fields.get("l"))] += count

    # A source line is covered when every line point that holds it was hit
    lines = {}
    branches = {}
    covers = {}
    for (path, kind, line, column, comment, span), count in counts.items():
        if kind == "line" and path.startswith(RTL_DIRS):
            for number in line_set(span):
                lines[(path, number)] = lines.get((path, number), True) and count > 0
        elif kind == "branch" and path.startswith(RTL_DIRS):
            branches[(path, int(line), column, comment)] = count > 0
        elif kind == "user" and path == COVER_FILE:
            covers[(int(line), comment)] = count

    # Exclusions
    rules = read_exclusions()
    for table in (lines, branches):
        for key in list(table):
            rule = next((r for r in rules if r[0] == key[0] and r[1] <= key[1] <= r[2]), None)
            if rule:
                rule[3] += 1
                del table[key]
    for path, first, last, used in rules:
        if not used:
            errors.append(f"exclusion {path} {first}-{last} matches no coverage point")

    # Per unit and total
    units = defaultdict(lambda: [0, 0, 0, 0])
    for column, table in ((0, lines), (2, branches)):
        for key, hit in table.items():
            units[unit_of(key[0])][column] += hit
            units[unit_of(key[0])][column + 1] += 1
    total = [sum(row[i] for row in units.values()) for i in range(4)]
    print(f"\n{'unit':<12} {'lines':>18} {'branches':>18}")
    for unit in sorted(units) + ["total"]:
        row = total if unit == "total" else units[unit]
        print(f"{unit:<12} {percent(row[0], row[1]):6.1f}% {row[0]:>5}/{row[1]:<5} "
              f"{percent(row[2], row[3]):6.1f}% {row[2]:>5}/{row[3]:<5}")
    print(f"{sum(rule[3] for rule in rules)} lines and branches excluded by {len(rules)} rules in {EXCLUSIONS}")

    # Largest runs of missed lines and branches, allowing short breaks
    missed = defaultdict(set)
    for table in (lines, branches):
        for key, hit in table.items():
            if not hit:
                missed[key[0]].add(key[1])
    gaps = []
    for path, numbers in missed.items():
        stretch = []
        for number in sorted(numbers):
            if stretch and number > stretch[-1] + 3:
                gaps.append((len(stretch), path, stretch[0], stretch[-1]))
                stretch = []
            stretch.append(number)
        gaps.append((len(stretch), path, stretch[0], stretch[-1]))
    print(f"\nlargest gaps (annotated sources in {BUILD}/annotated):")
    for size, path, first, last in sorted(gaps, key=lambda gap: (-gap[0], gap[1], gap[2]))[:GAPS_SHOWN]:
        print(f"  {path}:{first}-{last} ({size} missed)")

    # Cover points
    print()
    if not covers:
        errors.append(f"no cover points from {COVER_FILE}")
    for (line, name), count in sorted(covers.items()):
        print(f"{'hit ' if count else 'MISS'}  {name:<24} {count}")
        if not count:
            errors.append(f"cover point missed: {name}")

    for kind, hit, count in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        if percent(hit, count) < TARGET:
            errors.append(f"{kind} coverage {percent(hit, count):.1f}% is below {TARGET:.0f}%")


def main():
    start = time.time()
    sys.stdout.reconfigure(line_buffering=True)
    run_tests(sys.argv[1:])
    report()
    print(f"\ncoverage run took {time.time() - start:.0f} s")
    if errors:
        sys.exit("\n".join(errors))
    print("coverage met")


if __name__ == "__main__":
    main()
