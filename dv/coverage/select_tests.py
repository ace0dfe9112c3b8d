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


CHAIN_FOLDER = ROOT / "dv" / "unit" / "rx_chain"


def chain_level(test):
    """Top-level and unit chain tests, which the pick may leave out."""
    return (test["folder"].is_relative_to(run_coverage.TOP_FOLDER)
            or test["folder"].is_relative_to(CHAIN_FOLDER))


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
    """Processor seconds of each test's run, with the build of a test that has one of its own."""
    costs = {}
    for row in run_coverage.read_rows(build / "results.txt").values():
        words = row.split()
        if len(words) == 6 and words[3] == "pass":
            costs[words[0]] = float(words[5])
    for row in run_coverage.read_rows(build / "builds.txt").values():
        words = row.split()
        if len(words) == 5 and words[0] == words[4] and words[0] in costs:
            costs[words[0]] += float(words[2])
    return costs


def pick(candidates, points, costs, covered):
    """Greedy cover weighted by cost, then drop any pick that the others make redundant."""
    wanted = set().union(*(points[name] for name in candidates)) - covered
    chosen = []
    left = set(wanted)
    while left:
        best = max((name for name in candidates if name not in chosen),
                   key=lambda name: len(points[name] & left) / max(costs[name], 1.0))
        if not points[best] & left:
            break
        chosen.append(best)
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
    points, costs, source = {}, {}, {}
    with tempfile.TemporaryDirectory() as scratch:
        for folder in map(lambda name: pathlib.Path(name).resolve(), options.data):
            checkout = folder.parent.parent
            folder_costs = read_costs(folder)
            for test in tests:
                data = folder / "tests" / test["name"] / "coverage.dat"
                if data.is_file() and test["name"] in folder_costs:
                    points[test["name"]] = read_points(data, checkout, pathlib.Path(scratch))
                    costs[test["name"]] = folder_costs[test["name"]]
                    source[test["name"]] = folder
            print(f"select: read {sum(1 for name in source.values() if name == folder)} tests "
                  f"from {folder}", flush=True)

    units = [test["name"] for test in tests if not chain_level(test)]
    tops = [test["name"] for test in tests if chain_level(test) and test["name"] in points]
    unseen = [test["name"] for test in tests if test["name"] not in points]
    for name in unseen:
        print(f"select: no data from {name}, so coverage will run it until the pick is redone")
    covered = set().union(*(points[name] for name in units if name in points))
    whole = covered.union(*(points[name] for name in tops))
    chosen = pick(tops, points, costs, covered)
    kept = covered.union(*(points[name] for name in chosen))
    if kept != whole:
        sys.exit(f"select: the pick misses {len(whole - kept)} points")

    # Count what each test alone adds to the selection
    runs = [name for name in units if name in points] + chosen
    counts = collections.Counter(point for name in runs for point in points[name])
    alone = {name: sum(1 for point in points[name] if counts[point] == 1) for name in runs}
    kinds = collections.Counter(point[0] for point in whole)
    dropped = [name for name in tops if name not in chosen]
    spent = sum(costs[name] for name in chosen)
    saved = sum(costs[name] for name in dropped)

    text = [
        "# Generated by dv/coverage/select_tests.py from the per-test data of a whole",
        "# make coverage run; do not edit. Coverage runs the tests marked run, every unit-level",
        "# test among them, and leaves out the top-level and chain tests marked skip. A test named in",
        "# neither runs.",
        f"# Together they hit the {kinds['line']} RTL lines, {kinds['branch']} RTL branches and "
        f"{kinds['bin']} cover point bins that all",
        f"# {len(points)} tests with data hit. The picked top-level and chain tests took {spent:.0f} s of "
        f"processor time, the skipped ones {saved:.0f} s.",
        "# run NAME SECONDS POINTS_ONLY_IT_HITS, skip NAME SECONDS",
        *[f"run {name} {costs[name]:.0f} {alone[name]}" for name in runs],
        *[f"skip {name} {costs[name]:.0f}" for name in sorted(dropped)],
        "",
    ]
    pathlib.Path(options.out).write_text("\n".join(text))
    print(f"select: {len(chosen)} of {len(tops)} top-level and chain tests, {spent:.0f} s of "
          f"{spent + saved:.0f} s of processor time, hit all {len(whole)} points; "
          f"wrote {options.out}")


if __name__ == "__main__":
    main()
