#!/usr/bin/env python3
"""Long tests outside CI"""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

LONG = ROOT / "dv" / "long_tests.txt"
README = ROOT / "README.md"


def known_issues(text):
    """The rows of the README's known issues section."""
    match = re.search(r"^## Known issues\n(.*?)(?=^## |\Z)", text, re.M | re.S)
    if not match:
        sys.exit("long: README.md has no Known issues section")
    return [line for line in match.group(1).splitlines() if line.startswith("|")]


def main():
    tests = {test["name"]: test for test in run_tests.read_list(run_tests.TEST_LIST)}
    leaving = set()
    for name in run_tests.SET_ASIDE:
        leaving |= run_tests.read_set_aside(ROOT / "dv" / name, tests.values()) or set()
    rows = known_issues(README.read_text())
    problems = []

    # Check each long test against its twin and the README
    pairs = []
    for line in LONG.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2:
            sys.exit(f"long: cannot parse '{line}'")
        pairs.append(words)
    for name, twin in pairs:
        test = tests.get(name)
        other = tests.get(twin)
        if test is None or other is None:
            problems.append(f"{name}: it or its twin {twin} is not in dv/tests.list")
            continue
        if other["folder"] != test["folder"] or other["symbols"] >= test["symbols"]:
            problems.append(f"{name}: {twin} is not a smaller size of the same test folder")
        if twin in leaving:
            problems.append(f"{name}: its twin {twin} is left out of make test as well")
        if not any(f"`{name}`" in row and "`make test-long`" in row for row in rows):
            problems.append(f"{name}: no known issue in README.md names it with make test-long")
        print(f"long: {name}, twin {twin} in make test", flush=True)

    if problems:
        for problem in problems:
            print(f"long: {problem}")
        sys.exit(1)
    print(f"long: dv/long_tests.txt checked, {len(pairs)} tests")


if __name__ == "__main__":
    main()
