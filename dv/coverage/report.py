#!/usr/bin/env python3
"""Coverage report"""

import argparse
import collections
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TARGET = 90.0


def unit_of_files():
    """Map each RTL file to the unit whose file list names it."""
    owner = {}
    for listing in sorted((ROOT / "rtl").glob("chd_*.f")):
        unit = listing.stem.removeprefix("chd_")
        if unit == "top":
            continue
        for line in listing.read_text().splitlines():
            words = line.split("//", 1)[0].split()
            if words and not words[0].startswith("-"):
                owner.setdefault(f"rtl/{words[0]}", unit)
    return owner


def read_exclusions(path):
    """Read 'file:line[-line] kind reason' rows, each with its reason."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(line|branch|all)\s+(\S.*)", text)
        if not match:
            sys.exit(f"{path.name}:{number}: cannot parse '{line}' (file:line kind reason)")
        first = int(match[2])
        last = int(match[3] or first)
        rows.append((match[1], first, last, match[4], match[5]))
    return rows


def excluded(rows, name, line, kind):
    return any(name == file and first <= line <= last and wanted in (kind, "all")
               for file, first, last, wanted, _ in rows)


def relative(path):
    real = pathlib.Path(os.path.realpath(path))
    try:
        return str(real.relative_to(ROOT))
    except ValueError:
        return str(real)


def parse_info(path):
    """Return per file: line -> hits, and (line, block, branch) -> hits."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    name = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            name = relative(text[3:])
        elif text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            key = int(number)
            lines[name][key] = max(lines[name].get(key, 0), int(hits))
        elif text.startswith("BRDA:"):
            number, block, branch, hits = text[5:].split(",")
            key = (int(number), block, branch)
            value = 0 if hits == "-" else int(hits)
            branches[name][key] = max(branches[name].get(key, 0), value)
    return lines, branches


def user_points(path):
    """Return (file, line, name) -> hits for the user cover points."""
    points = collections.Counter()
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:]
                      if "\x02" in item)
        if fields.get("page", "").startswith("v_user"):
            key = (relative(fields.get("f", "?")), int(fields.get("l", 0)), fields.get("o", ""))
            points[key] += int(match[2])
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal" / "coverage"))
    parser.add_argument("--exclusions", default=str(pathlib.Path(__file__).parent / "exclusions.txt"))
    options = parser.parse_args()
    build = pathlib.Path(options.build).resolve()
    failures = []

    # Find every test's coverage file
    tests = run_tests.read_list(run_tests.TEST_LIST)
    found = []
    for test in tests:
        if "build_only" in test["features"]:
            print(f"coverage: {test['name']} is built only, so it gives no data")
            continue
        data = build / "tests" / test["name"] / "coverage.dat"
        if data.is_file():
            found.append(data)
            continue
        log = build / "tests" / test["name"] / "run.log"
        text = log.read_text(errors="replace") if log.is_file() else ""
        errors = [line for line in text.splitlines() if line.startswith("%Error")]
        reason = errors[0] if errors else ("not run" if not text else "no coverage file")
        print(f"coverage: no data from {test['name']}: {reason}")
        failures.append(f"test {test['name']} gave no coverage")
    print(f"coverage: {len(found)} of {len(tests)} tests gave coverage data", flush=True)
    if not found:
        sys.exit("coverage: nothing to merge")

    # Merge and annotate with the Verilator tools
    merged = build / "merged.dat"
    info = build / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, found)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)

    rows = read_exclusions(pathlib.Path(options.exclusions))
    lines, branches = parse_info(info)
    owner = unit_of_files()

    # Sum per file and per unit, RTL only
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    print(f"\n{'file':40} {'lines':>14} {'branches':>14}")
    for name in sorted(owner):
        file_lines = {k: v for k, v in lines.get(name, {}).items()
                      if not excluded(rows, name, k, "line")}
        file_branches = {k: v for k, v in branches.get(name, {}).items()
                         if not excluded(rows, name, k[0], "branch")}
        counts = [sum(1 for v in file_lines.values() if v), len(file_lines),
                  sum(1 for v in file_branches.values() if v), len(file_branches)]
        if name not in lines and name not in branches:
            print(f"{name:40} {'no coverage points':>29}")
        else:
            print(f"{name:40} {percent(counts[0], counts[1]):6.1f}% {counts[0]:3}/{counts[1]:<4}"
                  f" {percent(counts[2], counts[3]):6.1f}% {counts[2]:3}/{counts[3]:<4}")
        unit = per_unit[owner[name]]
        unit[4] += name in lines or name in branches
        for index in range(4):
            unit[index] += counts[index]

    print(f"\n{'unit':10} {'lines':>8} {'branches':>9}")
    total = [0, 0, 0, 0]
    for unit, counts in sorted(per_unit.items()):
        line_figure = percent(counts[0], counts[1])
        branch_figure = percent(counts[2], counts[3])
        note = ""
        if not counts[4]:
            print(f"{unit:10} {'no data':>8}")
            failures.append(f"unit {unit} built by no test")
            continue
        if line_figure < TARGET or branch_figure < TARGET:
            note = f"  under {TARGET:.0f} %"
            failures.append(f"unit {unit} under {TARGET:.0f} %")
        print(f"{unit:10} {line_figure:7.1f}% {branch_figure:8.1f}%{note}")
        for index in range(4):
            total[index] += counts[index]
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"{'all RTL':10} {line_figure:7.1f}% {branch_figure:8.1f}%")
    if line_figure < TARGET or branch_figure < TARGET:
        failures.append(f"RTL as a whole under {TARGET:.0f} %")

    # List the exclusions and the user cover points
    print(f"\nexclusions: {len(rows)}")
    for file, first, last, kind, reason in rows:
        span = f"{first}" if first == last else f"{first}-{last}"
        print(f"  {file}:{span} {kind}: {reason}")
    points = user_points(merged)
    print(f"\ncover points: {len(points)}")
    for (file, line, name), hits in sorted(points.items()):
        print(f"  {file}:{line} {name} {hits}")
        if hits == 0:
            failures.append(f"cover point {file}:{line} never hit")
    if not points:
        failures.append("no cover points in the testbenches or checkers")

    if failures:
        print("\ncoverage: failed:")
        for failure in failures:
            print(f"  {failure}")
        sys.exit(1)
    print("\ncoverage: every figure meets the target")


if __name__ == "__main__":
    main()
