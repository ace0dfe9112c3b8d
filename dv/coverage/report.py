#!/usr/bin/env python3
"""Coverage report"""

import argparse
import collections
import os
import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402
sys.path.insert(0, str(HERE))
import run_coverage  # noqa: E402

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
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text or text == "end_of_record" or re.match(r"(TN|LF|LH|BRF|BRH|FNF|FNH):", text):
            continue
        if not re.fullmatch(r"SF:.+|DA:\d+,\d+(,\S+)?|BRDA:\d+,\d+,\w+,(\d+|-)", text):
            sys.exit(f"coverage: {path}:{number}: cannot parse '{text[:80]}'")
        if text.startswith("SF:"):
            name = relative(text[3:])
        elif text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            key = int(number)
            lines[name][key] = max(lines[name].get(key, 0), int(hits))
        elif text.startswith("BRDA:"):
            number, block, branch, hits = text[5:].split(",")
            # A block is a statement group of line coverage, not an arm of a branch
            if branch == "block":
                continue
            key = (int(number), block, branch)
            value = 0 if hits == "-" else int(hits)
            branches[name][key] = max(branches[name].get(key, 0), value)
    return lines, branches


def read_data(path):
    """Return (file, bin) -> hits of the covergroup bins; stop on a line it cannot read."""
    bins = collections.Counter()
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            sys.exit(f"coverage: {path}:{number}: cannot parse '{text[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:]
                      if "\x02" in item)
        if fields.get("page", "").startswith("v_covergroup"):
            key = (relative(fields.get("f", "?")), fields.get("h", "?"))
            bins[key] += int(match[2])
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_recorded(path):
    """Read the recorded line and branch figures per unit and the cover point bins known to miss."""
    recorded = {"units": {}, "missed": set()}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if words[0] == "missed" and len(words) == 2:
            recorded["missed"].add(words[1])
        elif len(words) == 3 and re.fullmatch(r"\d+(\.\d+)?", words[1]) and re.fullmatch(
                r"\d+(\.\d+)?", words[2]):
            recorded["units"][words[0]] = (float(words[1]), float(words[2]))
        else:
            sys.exit(f"{path.name}:{number}: cannot parse '{line}'")
    if not recorded["units"]:
        sys.exit(f"{path.name}: no recorded figures")
    return recorded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--exclusions", default=str(HERE / "exclusions.txt"))
    parser.add_argument("--recorded", default=str(HERE / "recorded.txt"))
    parser.add_argument("--sizes", type=int, nargs="+", default=[16])
    parser.add_argument("--selection", default=None,
                        help="report the tests that this file from select_tests.py picks")
    options = parser.parse_args()
    build = pathlib.Path(options.build).resolve()
    broken = []
    misses = []

    # Find every test's result and coverage file
    tests, left, orphans = run_coverage.choose_tests(run_tests.read_list(run_tests.TEST_LIST),
                                                     options.sizes)
    for name in orphans:
        broken.append(f"test {name} has no twin of the sizes {options.sizes}")
    print(f"coverage: {len(left)} tests of other sizes left out, their twins run instead")
    if options.selection:
        tests, skipped = run_coverage.apply_selection(tests, pathlib.Path(options.selection))
        print(f"coverage: {len(skipped)} tests left out by the pick in "
              f"{pathlib.Path(options.selection).name}")
    results = {}
    summary = build / "results.txt"
    if not summary.is_file():
        sys.exit(f"coverage: no {summary}, so no run to report")
    for line in summary.read_text().splitlines():
        words = line.split()
        if len(words) not in (5, 6):
            sys.exit(f"coverage: {summary}: cannot parse '{line}'")
        name, state, group, result = words[:4]
        results[name] = (state, group, result)
    found = []
    for test in tests:
        name = test["name"]
        if "build_only" in test["features"]:
            print(f"coverage: {name} is built only, so it gives no data")
            continue
        if name not in results:
            broken.append(f"test {name} was not run")
            continue
        state, _, result = results[name]
        data = build / "tests" / name / "coverage.dat"
        if result != "pass":
            note = "a known issue" if state == "known" else "not a known issue"
            print(f"coverage: {name} failed in Verilator, {note}")
            if state != "known":
                broken.append(f"test {name} failed in Verilator")
        if data.is_file():
            found.append(data)
        elif state == "known":
            print(f"coverage: no data from {name}, a known issue")
        else:
            broken.append(f"test {name} gave no coverage data")
    print(f"coverage: {len(found)} of {len(tests)} tests gave coverage data", flush=True)
    if not found:
        sys.exit("coverage: nothing to merge")

    # Merge and annotate with the Verilator tools
    merged = build / "merged.dat"
    info = build / "merged.info"
    print("coverage: merging", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, found)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)

    rows = read_exclusions(pathlib.Path(options.exclusions))
    recorded = read_recorded(pathlib.Path(options.recorded))
    lines, branches = parse_info(info)
    owner = unit_of_files()
    for file, first, last, _, _ in rows:
        path = ROOT / file
        if not path.is_file() or last > len(path.read_text().splitlines()):
            broken.append(f"exclusion {file}:{first}-{last} names no such lines")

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
            print(f"{name:40} {percent(counts[0], counts[1]):6.1f}% {counts[0]:4}/{counts[1]:<4}"
                  f" {percent(counts[2], counts[3]):6.1f}% {counts[2]:4}/{counts[3]:<4}")
        unit = per_unit[owner[name]]
        unit[4] += name in lines or name in branches
        for index in range(4):
            unit[index] += counts[index]

    print(f"\n{'unit':10} {'lines':>8} {'branches':>9}")
    figures = {}
    total = [0, 0, 0, 0]
    for unit, counts in sorted(per_unit.items()):
        if not counts[4]:
            print(f"{unit:10} {'no data':>8}")
            broken.append(f"unit {unit} built by no test")
            continue
        line_figure = percent(counts[0], counts[1])
        branch_figure = percent(counts[2], counts[3])
        note = ""
        if line_figure < TARGET or branch_figure < TARGET:
            note = f"  under {TARGET:.0f} %"
            misses.append(f"unit {unit} under {TARGET:.0f} %")
        print(f"{unit:10} {line_figure:7.1f}% {branch_figure:8.1f}%{note}")
        figures[unit] = (line_figure, branch_figure)
        for index in range(4):
            total[index] += counts[index]
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"{'all RTL':10} {line_figure:7.1f}% {branch_figure:8.1f}%  "
          f"({total[0]} of {total[1]} lines, {total[2]} of {total[3]} branches)")
    figures["all"] = (line_figure, branch_figure)
    if line_figure < TARGET or branch_figure < TARGET:
        misses.append(f"RTL as a whole under {TARGET:.0f} %")

    # List the exclusions and the cover points
    print(f"\nexclusions: {len(rows)}")
    for file, first, last, kind, reason in rows:
        span = f"{first}" if first == last else f"{first}-{last}"
        print(f"  {file}:{span} {kind}: {reason}")
    points = collections.Counter()
    for data in found:
        points.update(read_data(data))
    hit = sum(1 for hits in points.values() if hits)
    print(f"\ncover points: {hit} of {len(points)} bins hit")
    for (file, name), hits in sorted(points.items()):
        known = " (known miss)" if not hits and name in recorded["missed"] else ""
        print(f"  {file} {name} {hits}{known}")
        if not hits:
            misses.append(f"cover point {name} never hit")
            if name not in recorded["missed"]:
                broken.append(f"cover point {name} never hit and not recorded as a known miss")
    if not points:
        broken.append("no cover points in the testbenches")

    # Hold the recorded figures of every unit that has them
    print(f"\nrecorded in {pathlib.Path(options.recorded).name}: {len(recorded['units'])} figures, "
          f"{len(recorded['missed'])} cover point bins known to miss")
    for unit, (line_record, branch_record) in sorted(recorded["units"].items()):
        if min(line_record, branch_record) < TARGET:
            broken.append(f"{unit}: floor of {line_record:.1f} % and {branch_record:.1f} % "
                          f"under the target of {TARGET:.0f} %")
        if unit not in figures:
            continue
        line_figure, branch_figure = figures[unit]
        if round(line_figure, 1) < line_record or round(branch_figure, 1) < branch_record:
            broken.append(f"{unit}: {line_figure:.1f} % of lines and {branch_figure:.1f} % of "
                          f"branches, under the recorded {line_record:.1f} % and "
                          f"{branch_record:.1f} %")
    if misses:
        print("\ncoverage: the target is missed:")
        for miss in misses:
            print(f"  {miss}")
    if broken:
        print("\ncoverage: failed:")
        for failure in broken:
            print(f"  {failure}")
        sys.exit(1)
    if misses:
        print("\ncoverage: no drop below the recorded figures, so the known misses do not fail")
    else:
        print("\ncoverage: every figure meets the target")


if __name__ == "__main__":
    main()
