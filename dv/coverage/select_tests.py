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
    if path.is_absolute() and path.is_relative_to(ROOT):
        return str(path.relative_to(ROOT))
    return name


def read_points(data, checkout, scratch, exclusions):
    """Return the RTL lines, RTL branches and cover point bins that one test hit, and all it saw."""
    info = scratch / "test.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(data)], check=True)
    lines, branches = report.parse_info(info)
    points, seen = set(), set()
    for name, hits in lines.items():
        file = normalize(name, checkout)
        if file.startswith("rtl/"):
            for line, count in hits.items():
                if not report.excluded(exclusions, file, line, "line"):
                    seen.add(("line", file, line))
                    if count:
                        points.add(("line", file, line))
    for name, hits in branches.items():
        file = normalize(name, checkout)
        if file.startswith("rtl/"):
            for key, count in hits.items():
                if not report.excluded(exclusions, file, key[0], "branch"):
                    seen.add(("branch", file, *key))
                    if count:
                        points.add(("branch", file, *key))
    for (name, bin_name), count in report.read_data(data).items():
        seen.add(("bin", normalize(name, checkout), bin_name))
        if count:
            points.add(("bin", normalize(name, checkout), bin_name))
    return points, seen


def short_falls(hit, seen, owner):
    """The units, and all RTL, whose lines or branches stay under the target with these hits."""
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for point in seen:
        if point[0] == "bin":
            continue
        offset = 0 if point[0] == "line" else 2
        for unit in (owner.get(point[1], "?"), "all"):
            totals[unit][offset + 1] += 1
            totals[unit][offset] += point in hit
    return {unit for unit, (lines, line_total, branches, branch_total) in totals.items()
            if report.percent(lines, line_total) < report.TARGET
            or report.percent(branches, branch_total) < report.TARGET}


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


def pick_within(candidates, points, costs, build_of, build_costs, budget, seen, owner):
    """Pick for a processor-time budget, counting each build once.

    Every cover point bin that a candidate hits comes first, then the tests that lift each
    unit and all RTL to the target, both by the most needed points per second. Further tests
    join by the most new points per second while they fit the budget. Last, any pick whose
    points the others hit is dropped, the dearest first.
    """
    chosen = []
    opened = set()
    hit = set()

    def price(name):
        build = build_of.get(name)
        extra = build_costs.get(build, 0.0) if build is not None and build not in opened else 0.0
        return max(costs[name] + extra, 1.0)

    def take(name):
        chosen.append(name)
        opened.add(build_of.get(name))
        hit.update(points[name])

    def spent():
        return (sum(costs[name] for name in chosen)
                + sum(build_costs.get(build, 0.0) for build in opened if build is not None))

    # Hit every bin
    bins = {point for name in candidates for point in points[name] if point[0] == "bin"}
    while bins - hit:
        best = max((name for name in candidates if name not in chosen),
                   key=lambda name: len(points[name] & (bins - hit)) / price(name))
        take(best)

    # Lift every unit to the target
    while short := short_falls(hit, seen, owner):
        def needed(name):
            return sum(1 for point in points[name] - hit if point[0] != "bin"
                       and (owner.get(point[1]) in short or "all" in short))
        best = max((name for name in candidates if name not in chosen),
                   key=lambda name: needed(name) / price(name))
        if not needed(best):
            sys.exit(f"select: no test lifts {' '.join(sorted(short))} to {report.TARGET:.0f} %")
        take(best)
    required = spent()

    # Fill the budget
    while True:
        fits = [name for name in candidates if name not in chosen
                and points[name] - hit and spent() + price(name) <= budget]
        if not fits:
            break
        take(max(fits, key=lambda name: len(points[name] - hit) / price(name)))

    # Drop the dearest picks first while the others still hit every point
    for name in sorted(chosen, key=lambda name: -costs[name]):
        others = set().union(*(points[other] for other in chosen if other != name))
        if hit <= others:
            chosen.remove(name)
    return chosen, required


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", nargs="+", default=[str(ROOT / "build" / "coverage")],
                        help="coverage build folders of whole runs; a later one wins for a test")
    parser.add_argument("--sizes", type=int, nargs="+", default=[16])
    parser.add_argument("--out", default=str(run_coverage.SELECTION))
    parser.add_argument("--budget", type=float, default=None,
                        help="processor seconds of builds and runs; the pick then need not hit "
                        "every point, only every bin and the target of every unit")
    options = parser.parse_args()
    exclusions = report.read_exclusions(HERE / "exclusions.txt")
    owner = report.unit_of_files()

    tests, _, _ = run_coverage.choose_tests(run_tests.read_list(run_tests.TEST_LIST), options.sizes)
    tests = [test for test in tests if "build_only" not in test["features"]]

    # Read every test's hits, from the last folder that has them
    points, costs, source, build_of, build_costs = {}, {}, {}, {}, {}
    seen = set()
    with tempfile.TemporaryDirectory() as scratch:
        for folder in map(lambda name: pathlib.Path(name).resolve(), options.data):
            checkout = folder.parent.parent
            folder_costs, folder_builds = read_costs(folder)
            for test in tests:
                data = folder / "tests" / test["name"] / "coverage.dat"
                if data.is_file() and test["name"] in folder_costs:
                    points[test["name"]], saw = read_points(data, checkout,
                                                            pathlib.Path(scratch), exclusions)
                    seen |= saw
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
        if options.budget is None:
            print(f"select: no data from {name}, so coverage will run it until the pick is redone")
        else:
            print(f"select: no data from {name}, so the pick skips it")
    whole = set().union(*(points[name] for name in candidates))
    if options.budget is None:
        chosen = pick(candidates, points, costs, set(), build_of, build_costs)
        required = None
    else:
        chosen, required = pick_within(candidates, points, costs, build_of, build_costs,
                                       options.budget, seen, owner)
    kept = set().union(*(points[name] for name in chosen))
    if options.budget is None and kept != whole:
        sys.exit(f"select: the pick misses {len(whole - kept)} points")

    # Count what each test alone adds to the selection
    runs = [name for name in candidates if name in chosen]
    counts = collections.Counter(point for name in runs for point in points[name])
    alone = {name: sum(1 for point in points[name] if counts[point] == 1) for name in runs}
    kinds = collections.Counter(point[0] for point in whole)
    kept_kinds = collections.Counter(point[0] for point in kept)
    dropped = [name for name in candidates if name not in chosen]
    builds_run = {build_of[name] for name in runs if name in build_of}
    builds_left = {build_of[name] for name in dropped if name in build_of} - builds_run
    spent = sum(costs[name] for name in runs) + sum(build_costs[name] for name in builds_run)
    saved = sum(costs[name] for name in dropped) + sum(build_costs[name] for name in builds_left)

    if options.budget is None:
        summary = [
            "# Generated by dv/coverage/select_tests.py from the per-test data of a whole",
            "# make coverage run; do not edit. Coverage runs the tests marked run and leaves out",
            "# the tests marked skip. A test named in neither runs.",
            f"# Together they hit the {kinds['line']} RTL lines, {kinds['branch']} RTL branches and "
            f"{kinds['bin']} cover point bins that all",
            f"# {len(points)} tests with data hit. The picked tests and their builds took "
            f"{spent:.0f} s of processor time, the skipped ones and the {len(builds_left)} builds "
            f"that only they need {saved:.0f} s.",
        ]
    else:
        summary = [
            "# Generated by dv/coverage/select_tests.py --budget "
            f"{options.budget:.0f} from the per-test data of",
            "# make coverage runs; do not edit. Coverage runs the tests marked run and leaves out",
            "# the tests marked skip, those without data (seconds -) among them. A test named in",
            "# neither runs.",
            f"# Together they hit {kept_kinds['line']} of the {kinds['line']} RTL lines, "
            f"{kept_kinds['branch']} of the {kinds['branch']} RTL branches and "
            f"{kept_kinds['bin']} of the {kinds['bin']} cover point bins",
            f"# that the {len(points)} tests with data hit. The picked tests and their builds took "
            f"{spent:.0f} s of processor time,",
            f"# {required:.0f} s of it for every bin and the target of every unit.",
        ]
    text = [
        *summary,
        "# run NAME SECONDS POINTS_ONLY_IT_HITS, skip NAME SECONDS",
        *[f"run {name} {costs[name]:.0f} {alone[name]}" for name in runs],
        *[f"skip {name} {costs[name]:.0f}" for name in sorted(dropped)],
        *([f"skip {name} -" for name in unseen] if options.budget is not None else []),
        "",
    ]
    pathlib.Path(options.out).write_text("\n".join(text))
    print(f"select: {len(chosen)} of {len(candidates)} tests, {spent:.0f} s of "
          f"{spent + saved:.0f} s of processor time with their builds, hit {len(kept)} of "
          f"{len(whole)} points; wrote {options.out}")
    if options.budget is not None:
        for point in sorted(whole - kept, key=str):
            print(f"select: the pick misses {' '.join(map(str, point))}")


if __name__ == "__main__":
    main()
