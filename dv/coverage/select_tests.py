#!/usr/bin/env python3
"""Coverage test selection"""

import argparse
import collections
import pathlib
import subprocess
import sys
import tempfile

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402
sys.path.insert(0, str(HERE))
import report  # noqa: E402
import run_coverage  # noqa: E402


def normalize(name, checkout):
    """A source's path relative to the checkout whose run wrote the data."""
    path = pathlib.Path(name)
    if path.is_absolute() and path.is_relative_to(checkout):
        return str(path.relative_to(checkout))
    return name


def read_points(data, checkout, scratch):
    """Return the RTL lines, RTL branches and cover point bins that one test hit."""
    info = scratch / "test.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(data)], check=True)
    lines, branches = report.parse_info(info)
    points = set()
    for name, hits in lines.items():
        file = normalize(name, checkout)
        if file.startswith("rtl/"):
            points.update(("line", file, line) for line, count in hits.items() if count)
    for name, hits in branches.items():
        file = normalize(name, checkout)
        if file.startswith("rtl/"):
            points.update(("branch", file, *key) for key, count in hits.items() if count)
    for (name, bin_name), count in report.read_data(data).items():
        if count:
            points.add(("bin", normalize(name, checkout), bin_name))
    return points


def read_costs(build):
    """Processor seconds of each test's run, and of each build with the tests it served."""
    costs = {}
    for row in run_coverage.read_rows(build / "results.txt").values():
        words = row.split()
        # Count a known issue's run too, as the report merges its data
        if len(words) == 6 and (words[3] == "pass" or words[1] == "known"):
            costs[words[0]] = float(words[5])
    builds = {}
    for row in run_coverage.read_rows(build / "builds.txt").values():
        words = row.split()
        if len(words) >= 5:
            builds[words[0]] = (float(words[2]), words[4:])
    return costs, builds


def pick(candidates, points, costs, covered, build_of, build_costs):
    """Greedy cover weighted by cost, then drop any pick that the others make redundant.

    A test's cost is its run, plus its build while no chosen test shares that build.
    """
    wanted = set().union(*(points[name] for name in candidates)) - covered
    chosen = []
    opened = set()
    left = set(wanted)

    def price(name):
        build = build_of.get(name)
        extra = build_costs.get(build, 0.0) if build is not None and build not in opened else 0.0
        return max(costs[name] + extra, 1.0)

    while left:
        best = max((name for name in candidates if name not in chosen),
                   key=lambda name: len(points[name] & left) / price(name))
        if not points[best] & left:
            break
        chosen.append(best)
        opened.add(build_of.get(best))
        left -= points[best]

    # Drop the dearest picks first while the others still hit every point
    for name in sorted(chosen, key=lambda name: -costs[name]):
        others = set().union(*(points[other] for other in chosen if other != name))
        if wanted <= others | covered:
            chosen.remove(name)
    return chosen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", nargs="+", default=[str(ROOT / "build" / "coverage")],
                        help="coverage build folders of whole runs; a later one wins for a test")
    parser.add_argument("--sizes", type=int, nargs="+", default=[16])
    parser.add_argument("--out", default=str(run_coverage.SELECTION))
    options = parser.parse_args()

    tests, _, _ = run_coverage.choose_tests(run_tests.read_list(run_tests.TEST_LIST), options.sizes)
    tests = [test for test in tests if "build_only" not in test["features"]]

    # Read every test's hits, from the last folder that has them
    points, costs, source, build_of, build_costs = {}, {}, {}, {}, {}
    with tempfile.TemporaryDirectory() as scratch:
        for folder in map(lambda name: pathlib.Path(name).resolve(), options.data):
            checkout = folder.parent.parent
            folder_costs, folder_builds = read_costs(folder)
            for test in tests:
                data = folder / "tests" / test["name"] / "coverage.dat"
                if data.is_file() and test["name"] in folder_costs:
                    points[test["name"]] = read_points(data, checkout, pathlib.Path(scratch))
                    costs[test["name"]] = folder_costs[test["name"]]
                    source[test["name"]] = folder
            for name, (seconds, served) in folder_builds.items():
                build_costs[name] = seconds
                for test in served:
                    if source.get(test) == folder:
                        build_of[test] = name
            print(f"select: read {sum(1 for name in source.values() if name == folder)} tests "
                  f"from {folder}", flush=True)

    # Pick among every test with data, so that a unit-level test also runs only when it adds a point
    candidates = [test["name"] for test in tests if test["name"] in points]
    unseen = [test["name"] for test in tests if test["name"] not in points]
    for name in unseen:
        print(f"select: no data from {name}, so coverage will run it until the pick is redone")
    whole = set().union(*(points[name] for name in candidates))
    chosen = pick(candidates, points, costs, set(), build_of, build_costs)
    kept = set().union(*(points[name] for name in chosen))
    if kept != whole:
        sys.exit(f"select: the pick misses {len(whole - kept)} points")

    # Count what each test alone adds to the selection
    runs = [name for name in candidates if name in chosen]
    counts = collections.Counter(point for name in runs for point in points[name])
    alone = {name: sum(1 for point in points[name] if counts[point] == 1) for name in runs}
    kinds = collections.Counter(point[0] for point in whole)
    dropped = [name for name in candidates if name not in chosen]
    builds_run = {build_of[name] for name in runs if name in build_of}
    builds_left = {build_of[name] for name in dropped if name in build_of} - builds_run
    spent = sum(costs[name] for name in runs) + sum(build_costs[name] for name in builds_run)
    saved = sum(costs[name] for name in dropped) + sum(build_costs[name] for name in builds_left)

    text = [
        "# Generated by dv/coverage/select_tests.py from the per-test data of a whole",
        "# make coverage run; do not edit. Coverage runs the tests marked run and leaves out",
        "# the tests marked skip. A test named in neither runs.",
        f"# Together they hit the {kinds['line']} RTL lines, {kinds['branch']} RTL branches and "
        f"{kinds['bin']} cover point bins that all",
        f"# {len(points)} tests with data hit. The picked tests and their builds took {spent:.0f} s "
        f"of processor time, the skipped ones and the {len(builds_left)} builds that only they need "
        f"{saved:.0f} s.",
        "# run NAME SECONDS POINTS_ONLY_IT_HITS, skip NAME SECONDS",
        *[f"run {name} {costs[name]:.0f} {alone[name]}" for name in runs],
        *[f"skip {name} {costs[name]:.0f}" for name in sorted(dropped)],
        "",
    ]
    pathlib.Path(options.out).write_text("\n".join(text))
    print(f"select: {len(chosen)} of {len(candidates)} tests, {spent:.0f} s of "
          f"{spent + saved:.0f} s of processor time with their builds, hit all {len(whole)} "
          f"points; wrote {options.out}")


if __name__ == "__main__":
    main()
