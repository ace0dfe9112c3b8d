#!/usr/bin/env python3
"""Coverage runs in Verilator"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TOP_FOLDER = ROOT / "dv" / "top"
HARNESS_LINE = re.compile(r"^\s*chd_top_harness\s*#\(\.SymbolsPerBeat\(SymbolsPerBeat\)\)\s+h\s*\(\);\s*$")
# Estimated peak memory of one compile job in GB, with the C++ split into small files and
# joined into several compile units per job; by default Verilator joins them into one unit
# per job, which takes 1.8 GB a job for the top-level testbench
TOP_JOB_MEMORY = 1.5
UNIT_JOB_MEMORY = 0.8
OUTPUT_SPLIT = 5000
OUTPUT_GROUPS = 4
# Verilator settings of a top-level test that gets a build of its own
OWN_BUILD_CONFIG = ROOT / "dv" / "coverage" / "own_build.vlt"
# Tests that make coverage runs, written by select_tests.py
SELECTION = ROOT / "dv" / "coverage" / "selected.txt"
# Testbench sources that join the build of the same testbench without them, with the reason
JOINED = ROOT / "dv" / "coverage" / "joined.txt"
HEADER = re.compile(r"^module\s+tb\b(?P<imports>.*?)#\(\s*parameter\s+int\s+SymbolsPerBeat\s*=\s*16\s*\);",
                    re.M | re.S)


def expand(file_list, seen=None):
    """Return the sources a file list names, in order, with nested lists expanded."""
    seen = [] if seen is None else seen
    folder = file_list.parent
    for line in file_list.read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if not words:
            continue
        if words[0] == "-F":
            expand((folder / words[1]).resolve(), seen)
        elif words[0].startswith("-"):
            raise ValueError(f"{file_list}: option '{words[0]}' is not handled")
        else:
            path = (folder / words[0]).resolve()
            if path not in seen:
                seen.append(path)
    return seen


def testbench(test):
    """The tb.sv that a top-level test runs: its own, or the one another test's folder holds."""
    own = test["folder"] / "tb.sv"
    if own.is_file():
        return own.resolve()
    found = [source for source in expand(test["folder"] / "test.f")
             if source.name == "tb.sv" and source.parent.parent == TOP_FOLDER]
    return found[0] if len(found) == 1 else None


def shared_sources(test):
    """Sources that a top-level test adds to the common list, or None if one is not shared."""
    folder = test["folder"]
    common = TOP_FOLDER / "common"
    sources = expand(folder / "test.f")
    plain = set(expand(common / "files.f")) | {testbench(test)}
    extra = [source for source in sources if source not in plain]
    if any(source.parent != common.resolve() for source in extra):
        return None
    return extra


def merge_body(test):
    """Return a top-level test's module body as a generate block, or None with a reason."""
    if testbench(test) is None:
        return None, "no one tb.sv in its folder or its file list"
    if shared_sources(test) is None:
        return None, "its file list names a source outside dv/top/common"
    source = testbench(test)
    text = source.read_text()
    header = HEADER.search(text)
    if not header:
        return None, "module header is not the usual one"
    body = text[header.end():]
    if body.count("endmodule") != 1:
        return None, "more than one module"
    body = body[:body.index("endmodule")]
    lines = body.splitlines()
    harness = [index for index, line in enumerate(lines) if HARNESS_LINE.match(line)]
    if len(harness) != 1 or body.count("chd_top_harness") != 1:
        return None, "not exactly one harness named h"
    if re.search(r"^\s*(always|always_ff|always_comb|final|assign)\b", body, re.M):
        return None, "has processes other than initial blocks"
    del lines[harness[0]]
    name = source.parent.name
    gated = 0
    for index, line in enumerate(lines):
        if re.match(r"^\s*initial\b", line):
            match = re.match(r"^(\s*)initial\s+begin\b(.*)$", line)
            if not match:
                return None, "an initial block without begin"
            lines[index] = f'{match[1]}initial if (selected("{name}")) begin{match[2]}'
            gated += 1
    if not gated:
        return None, "no initial block"
    imports = header["imports"].strip()
    block = [f"  if (1) begin : {name}", *["  " + line if line else "" for line in lines], "  end", ""]
    return (imports, "\n".join(block)), None


def write_top(tests, folder):
    """Write one testbench that runs any of the given top-level tests by +test=NAME."""
    imports = []
    blocks = []
    names = []
    for test in tests:
        if test["block"] in names:
            continue
        (test_imports, block), _ = merge_body(test)
        if test_imports and test_imports not in imports:
            imports.append(test_imports)
        blocks.append(block)
        names.append(test["block"])
    names = ", ".join(f'"{name}"' for name in names)
    text = [
        "// Top-level tests in one build, chosen by +test=NAME",
        "",
        "module tb",
        *[f"  {line}" for line in imports],
        "#(",
        "    parameter int SymbolsPerBeat = 16",
        ");",
        "",
        "  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();",
        "",
        "  function automatic bit selected(input string name);",
        "    string test;",
        "    if (!$value$plusargs(\"test=%s\", test)) return 0;",
        "    return test == name;",
        "  endfunction",
        "",
        "  initial begin",
        "    string test;",
        "    if (!$value$plusargs(\"test=%s\", test)) $fatal(1, \"missing +test=NAME\");",
        f"    if (!(test inside {{{names}}})) $fatal(1, \"no test %s in this build\", test);",
        "  end",
        "",
        *blocks,
        "endmodule",
        "",
    ]
    folder.mkdir(parents=True, exist_ok=True)
    # Add the observers that some tests add from the common folder, such as the slip log,
    # to the shared build, so that they run in every test of it
    common = TOP_FOLDER / "common" / "files.f"
    extra = []
    for test in tests:
        extra += [source for source in shared_sources(test) if source not in extra]
    write_if_changed(folder / "tb.sv", "\n".join(text))
    write_if_changed(folder / "test.f", "".join(f"{line}\n" for line in [
        f"-F {common}", *map(str, extra), str(folder / "tb.sv")]))
    return folder / "test.f"


def read_left_out():
    """Tests without a twin of the coverage sizes that coverage leaves out, with the reason."""
    path = ROOT / "dv" / "coverage" / "left_out.txt"
    entries = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, reason = line.split(None, 1)
            entries[name] = reason
    return entries


def choose_tests(tests, sizes):
    """Split the tests into those of the given sizes and the rest, each of which must have a twin."""
    chosen = [test for test in tests if test["symbols"] in sizes]
    left = [test for test in tests if test["symbols"] not in sizes]
    folders = {test["folder"] for test in chosen}
    left_out = read_left_out()
    orphans = [test["name"] for test in left
               if test["folder"] not in folders and test["name"] not in left_out]
    for test in left:
        if test["folder"] not in folders and test["name"] in left_out:
            print(f"coverage: {test['name']} left out without a twin: {left_out[test['name']]}",
                  flush=True)
    return chosen, left, orphans


def read_selection(path=SELECTION):
    """Return the tests that the pick runs, with their processor seconds, and those it skips."""
    chosen, dropped = {}, []
    if not path.is_file():
        sys.exit(f"coverage: no {path.name}, so no selection to run (redo it with select_tests.py)")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) == 4 and words[0] == "run":
            chosen[words[1]] = float(words[2])
        elif len(words) == 3 and words[0] == "skip":
            dropped.append(words[1])
        else:
            sys.exit(f"{path.name}:{number}: cannot parse '{line}'")
    return chosen, dropped


def apply_selection(tests, path=SELECTION):
    """Leave out the top-level tests that the pick skips; a test it has not seen still runs."""
    chosen, dropped = read_selection(path)
    names = {test["name"] for test in tests}
    for name in sorted((set(chosen) | set(dropped)) - names):
        print(f"coverage: {path.name} names {name}, which is not a test of the sizes run")
    unseen = [test["name"] for test in tests
              if test["name"] not in chosen and test["name"] not in dropped]
    if unseen:
        print(f"coverage: the pick has not seen {' '.join(unseen)}, so they run until it is redone",
              flush=True)

    # Start the longest runs of each build first, and a test the pick has not seen before them
    for test in tests:
        test["expected_seconds"] = chosen.get(test["name"], float("inf"))
    skipped = [test for test in tests if test["name"] in dropped]
    return [test for test in tests if test["name"] not in dropped], skipped


def write_if_changed(path, text):
    """Keep the file's time when its text is the same, so that a kept build stays valid."""
    if not path.is_file() or path.read_text() != text:
        path.write_text(text)


def plan_builds(tests, build):
    """Group the tests that can share one Verilator build."""
    groups = {}
    joined = read_joined()
    for test in tests:
        folder = test["folder"]
        random_init = "random_init" in test["features"]
        mergeable = folder.parent == TOP_FOLDER
        if mergeable:
            _, reason = merge_body(test)
            if reason:
                print(f"coverage: {test['name']} gets a build of its own: {reason}")
                mergeable = False
            else:
                test["block"] = testbench(test).parent.name
        if mergeable:
            key = ("top", test["symbols"])
            name = f"top_p{test['symbols']}"
        else:
            sources = expand(folder / "test.f")
            key = (tuple(source for source in sources if source not in joined), test["symbols"],
                   random_init)
            name = test["name"]
        group = groups.setdefault(key, {"name": name, "tests": [], "merged": mergeable,
                                        "top_level": folder.parent == TOP_FOLDER,
                                        "random_init": False, "symbols": test["symbols"],
                                        "joined": []})
        group["tests"].append(test)
        group["random_init"] |= random_init
        if not mergeable:
            group["joined"] += [source for source in sources
                                if source in joined and source not in group["joined"]]
    for group in groups.values():
        group["folder"] = build / "builds" / group["name"]
        if group["merged"]:
            group["file_list"] = write_top(group["tests"], group["folder"] / "source")
        elif group["joined"]:
            group["file_list"] = write_joined(group, joined)
        else:
            group["file_list"] = group["tests"][0]["folder"] / "test.f"
    return list(groups.values())


def read_joined():
    """Sources that may join another build of their testbench, by resolved path."""
    entries = {}
    for line in JOINED.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, reason = line.split(None, 1)
            entries[(ROOT / name).resolve()] = reason
    return entries


def write_joined(group, joined):
    """Write one file list with the group's sources and the joined ones that its tests add."""
    sources = [source for source in expand(group["tests"][0]["folder"] / "test.f")
               if source not in joined]
    for source in group["joined"]:
        users = [test["name"] for test in group["tests"] if source in expand(test["folder"] / "test.f")]
        print(f"coverage: {group['name']} builds with {source.relative_to(ROOT)} for "
              f"{' '.join(users)}: {joined[source]}", flush=True)
    folder = group["folder"] / "source"
    folder.mkdir(parents=True, exist_ok=True)
    write_if_changed(folder / "test.f", "".join(f"{source}\n" for source in sources + group["joined"]))
    return folder / "test.f"


def extra_sources(group):
    """Verilator settings that a build takes beside its file list."""
    return [OWN_BUILD_CONFIG] if group["top_level"] and not group["merged"] else []


def up_to_date(group):
    """Whether the group's binary is newer than every source it was built from."""
    binary = group["folder"] / "verilator" / "tb"
    if not binary.is_file():
        return False
    built = binary.stat().st_mtime
    sources = expand(group["file_list"]) + [group["file_list"]] + extra_sources(group)
    return all(source.stat().st_mtime < built for source in sources)


def available_memory():
    """MemAvailable of the machine in GB."""
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1e6
    return 0.0


def wait_for_memory(group, jobs, reserve):
    """Hold a build back until the machine has room for its compile jobs and the reserve."""
    need = reserve + jobs * (TOP_JOB_MEMORY if group["top_level"] else UNIT_JOB_MEMORY)
    told = False
    while available_memory() < need:
        if not told:
            print(f"coverage: {group['name']} waits for {need:.1f} GB of free memory", flush=True)
            told = True
        time.sleep(10)


def wait_for_other_build(objects):
    """Wait while a process of an earlier, stopped run still builds into this folder."""
    marker = f"-Mdir\0{objects}\0".encode()
    told = False
    while True:
        busy = False
        for entry in pathlib.Path("/proc").iterdir():
            try:
                busy = entry.name.isdigit() and marker in (entry / "cmdline").read_bytes()
            except OSError:
                continue
            if busy:
                break
        if not busy:
            return
        if not told:
            print(f"coverage: waits for an earlier run's build into {objects}", flush=True)
            told = True
        time.sleep(10)


RUNTIME_OBJECT = re.compile(r"verilated\w*\.[od]")
runtime_lock = threading.Lock()


def runtime_current(runtime):
    """Whether every kept runtime object is newer than each source its dependency file names."""
    for depends in runtime.glob("*.d"):
        built = depends.with_suffix(".o")
        if not built.is_file():
            return False
        names = depends.read_text().replace("\\\n", " ").split(":", 1)[-1].split()
        if any(not pathlib.Path(name).is_file()
               or pathlib.Path(name).stat().st_mtime > built.stat().st_mtime for name in names):
            return False
    return True


def seed_runtime(objects, runtime):
    """Copy in the Verilator runtime objects of an earlier build with the same flags."""
    with runtime_lock:
        if runtime.is_dir() and not runtime_current(runtime):
            shutil.rmtree(runtime)
        if not runtime.is_dir():
            return []
        for path in runtime.iterdir():
            shutil.copy2(path, objects / path.name)
        return sorted(path.name for path in runtime.glob("*.o"))


def keep_runtime(objects, runtime):
    """Keep a build's runtime objects for the builds after it."""
    with runtime_lock:
        if runtime.is_dir():
            return
        scratch = runtime.with_name(runtime.name + ".part")
        shutil.rmtree(scratch, ignore_errors=True)
        scratch.mkdir(parents=True)
        for path in objects.iterdir():
            if RUNTIME_OBJECT.fullmatch(path.name):
                shutil.copy2(path, scratch / path.name)
        scratch.rename(runtime)


def build_one(group, jobs, optimize, timeout, reuse):
    """Verilate and compile one testbench; return None or the failure."""
    folder = group["folder"]
    objects = folder / "verilator"
    wait_for_other_build(objects)
    if reuse and up_to_date(group):
        group["seconds"] = group["processor_seconds"] = 0.0
        group["reused"] = True
        print(f"coverage: {group['name']} is up to date, so it is not built again", flush=True)
        return None
    if objects.exists():
        shutil.rmtree(objects)
    objects.mkdir(parents=True)

    # Compile the runtime library once for each optimization level, since every build compiles
    # it with the same flags. The objects depend on the makefile that each build writes anew,
    # so make is told to take the copies as they are
    runtime = folder.parent.parent / f"runtime_O{optimize}"
    seeded = seed_runtime(objects, runtime)
    command = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
               "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-j", str(jobs),
               "-MAKEFLAGS", f"OPT_FAST=-O{optimize}", "-MAKEFLAGS", f"OPT_SLOW=-O{optimize}",
               "-MAKEFLAGS", f"OPT_GLOBAL=-O{optimize}", "--top-module", "tb",
               f"-GSymbolsPerBeat={group['symbols']}", "-Mdir", str(objects), "-o", "tb",
               "--output-split", str(OUTPUT_SPLIT), "--output-split-cfuncs", str(OUTPUT_SPLIT),
               "--output-groups", str(OUTPUT_GROUPS * jobs)]
    for name in seeded:
        command += ["-MAKEFLAGS", f"--old-file={name}"]
    # Draw X values at run time, so that one build serves a random start and a zero start
    if group["random_init"] or group["merged"]:
        command += ["--x-initial", "unique", "--x-assign", "unique"]
    # Look for includes beside each source, as the simulator does
    folders = dict.fromkeys(source.parent for source in expand(group["file_list"]))
    command += [f"-I{folder}" for folder in folders]
    command += [*map(str, extra_sources(group)), "-F", str(group["file_list"])]
    start = time.time()
    usage = []
    peaks = []
    with open(folder / "build.log", "w") as log:
        failure = run_tests.run_step(command, folder, log, timeout, os.environ, usage, peaks)
    group["seconds"] = time.time() - start
    group["processor_seconds"] = sum(usage)
    group["peak"] = max(peaks, default=0.0)
    if failure:
        return f"build {failure}, log: {folder / 'build.log'}"
    if not seeded:
        keep_runtime(objects, runtime)
    return None


def read_rows(path):
    """Rows of an earlier summary, by their first word."""
    if not path.is_file():
        return {}
    return {line.split()[0]: line for line in path.read_text().splitlines() if line.strip()}


def read_results(build, tests):
    """Results of an earlier run into this folder, as the runs give them."""
    by_name = {test["name"]: test for test in tests}
    results = {}
    for name, row in read_rows(build / "results.txt").items():
        words = row.split()
        if name in by_name and len(words) == 6:
            by_name[name]["processor_seconds"] = float(words[5])
            failure = None if words[3] == "pass" else "failed in the last run"
            results[name] = (by_name[name], failure, float(words[4]))
    return results


def kept(group, test, earlier, build):
    """Whether a test of a kept build ran from that binary and left its data."""
    data = build / "tests" / test["name"] / "coverage.dat"
    binary = group["folder"] / "verilator" / "tb"
    return (test["name"] in earlier and data.is_file()
            and data.stat().st_mtime > binary.stat().st_mtime)


def record(build, groups, results):
    """Write the results and build times so far, keeping the rows of tests not run this time."""
    rows = read_rows(build / "results.txt")
    for group in groups:
        for test in group["tests"]:
            if test["name"] not in results:
                continue
            _, failure, seconds = results[test["name"]]
            rows[test["name"]] = (f"{test['name']} {test['state']} {group['name']} "
                                  f"{'pass' if failure is None else 'fail'} {seconds:.0f} "
                                  f"{test.get('processor_seconds', 0.0):.0f}")
    (build / "results.txt").write_text("".join(f"{row}\n" for row in rows.values()))
    rows = read_rows(build / "builds.txt")
    for group in groups:
        if "seconds" in group and not group.get("reused"):
            rows[group["name"]] = (f"{group['name']} {group['seconds']:.0f} "
                                   f"{group['processor_seconds']:.0f} {group.get('peak', 0.0):.1f} "
                                   f"{' '.join(test['name'] for test in group['tests'])}")
    (build / "builds.txt").write_text("".join(f"{row}\n" for row in rows.values()))


def simulate_command(group, test, out):
    """The run of one test on its group's binary."""
    command = [str(group["folder"] / "verilator" / "tb"), f"+data_dir={out}",
               f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{out / 'coverage.dat'}",
               "+verilator+error+limit+1000"]
    if group["merged"]:
        command.append(f"+test={test['block']}")
    command.append("+verilator+rand+reset+2" if "random_init" in test["features"]
                   else "+verilator+rand+reset+0")
    return command


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--builds", type=int, default=2, help="builds at a time")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of each build")
    parser.add_argument("--jobs", type=int, default=3, help="test runs at a time")
    parser.add_argument("--memory-reserve", type=float, default=4.0,
                        help="GB of memory to leave free when a build starts")
    parser.add_argument("--optimize", default="0", help="C++ optimization level of unit builds")
    parser.add_argument("--optimize-top", default="0",
                        help="C++ optimization level of top-level builds")
    parser.add_argument("--timeout", type=int, default=3600,
                        help="processor seconds of each step of a build or run")
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--sizes", type=int, nargs="+", default=[16],
                        help="sizes to build; a test of another size needs a twin of these")
    parser.add_argument("--selection", default=None,
                        help="run the tests that this file from select_tests.py picks")
    parser.add_argument("--reuse", action="store_true",
                        help="keep a build that is newer than its sources, and the results and "
                        "data of its tests that ran from it")
    options = parser.parse_args()

    tests = run_tests.read_list(run_tests.TEST_LIST)

    # Leave out the other sizes, whose lines their twins run
    tests, left, orphans = choose_tests(tests, options.sizes)
    if orphans:
        sys.exit(f"coverage: no test of the sizes {options.sizes} runs the testbench of "
                 f"{' '.join(orphans)}")
    if left:
        print(f"coverage: {len(left)} tests of other sizes are left out, each with a twin of "
              f"the sizes {' '.join(map(str, options.sizes))}: "
              f"{' '.join(test['name'] for test in left)}", flush=True)

    # Leave out the tests that the pick skips
    if options.selection:
        tests, skipped = apply_selection(tests, pathlib.Path(options.selection))
        print(f"coverage: {len(skipped)} tests are left out by the pick in "
              f"{pathlib.Path(options.selection).name}, and make coverage-all runs them: "
              f"{' '.join(test['name'] for test in skipped)}", flush=True)
    if options.only:
        unknown = set(options.only) - {test["name"] for test in tests}
        if unknown:
            sys.exit(f"not in the test list: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in options.only]
    build = pathlib.Path(options.build).resolve()
    (build / "tests").mkdir(parents=True, exist_ok=True)
    groups = plan_builds(tests, build)

    # Build the largest testbenches first
    groups.sort(key=lambda group: (not group["merged"], not group["top_level"], -group["symbols"],
                                   -len(group["tests"])))
    print(f"coverage: {len(tests)} tests in {len(groups)} builds, {options.builds} builds of "
          f"{options.build_jobs} jobs and {options.jobs} runs at a time", flush=True)

    results = {}
    earlier = read_results(build, tests)
    lock = threading.Lock()
    start = time.time()

    def run_test(group, test):
        (build / "tests" / test["name"] / "coverage.dat").unlink(missing_ok=True)
        _, failure, seconds = run_tests.run_test(
            test, build / "tests", lambda out: simulate_command(group, test, out), options.timeout)
        with lock:
            results[test["name"]] = (test, failure, seconds)
            record(build, groups, results)
            tag = " known issue" if test["state"] == "known" else ""
            state = "PASS" if failure is None else f"FAIL  {failure}"
            print(f"coverage: {state} {test['name']} ({seconds:.0f} s){tag}", flush=True)

    # Start each test's run as soon as its build is done
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as run_pool:
        pending = list(groups)
        top_level_busy = [False]
        ready = threading.Condition()

        def next_group():
            """Take the first waiting build, with one top-level build at a time, the largest by far."""
            with ready:
                while pending:
                    for group in pending:
                        if not (group["top_level"] and top_level_busy[0]):
                            pending.remove(group)
                            top_level_busy[0] |= group["top_level"]
                            return group
                    ready.wait()
            return None

        def build_group(group):
            try:
                wait_for_other_build(group["folder"] / "verilator")
                if not (options.reuse and up_to_date(group)):
                    wait_for_memory(group, options.build_jobs, options.memory_reserve)
                optimize = options.optimize_top if group["top_level"] else options.optimize
                failure = build_one(group, options.build_jobs, optimize, options.timeout,
                                    options.reuse)
            finally:
                with ready:
                    if group["top_level"]:
                        top_level_busy[0] = False
                    ready.notify_all()
            print(f"coverage: built {group['name']} for {len(group['tests'])} tests in "
                  f"{group['seconds']:.0f} s, {group['processor_seconds']:.0f} s of processor time, "
                  f"{group.get('peak', 0.0):.1f} GB peak" + (f", {failure}" if failure else ""),
                  flush=True)
            jobs = []
            order = sorted(group["tests"], key=lambda test: -test.get("expected_seconds", 0.0))
            for test in order:
                if failure or "build_only" in test["features"]:
                    with lock:
                        results[test["name"]] = (test, failure, 0.0)
                    continue
                if group.get("reused") and kept(group, test, earlier, build):
                    with lock:
                        results[test["name"]] = earlier[test["name"]]
                    print(f"coverage: {test['name']} keeps its result and data from the last run",
                          flush=True)
                    continue
                jobs.append(run_pool.submit(run_test, group, test))
            return jobs

        def build_worker():
            jobs = []
            while (group := next_group()) is not None:
                jobs += build_group(group)
            return jobs

        with concurrent.futures.ThreadPoolExecutor(options.builds) as build_pool:
            workers = [build_pool.submit(build_worker) for _ in range(options.builds)]
            runs = [job for worker in workers for job in worker.result()]
        for job in runs:
            job.result()

    record(build, groups, results)
    processor = sum(group.get("processor_seconds", 0) for group in groups)
    processor += sum(test.get("processor_seconds", 0.0) for test in tests)
    print(f"coverage: {processor:.0f} s of processor time in builds and runs", flush=True)
    failed = [name for name, (test, failure, _) in results.items()
              if failure is not None and test["state"] != "known"]
    print(f"coverage: runs finished in {time.time() - start:.0f} s, "
          f"{len(results) - len(failed)} of {len(results)} as the list expects", flush=True)
    for name in sorted(failed):
        print(f"coverage: unexpected failure in Verilator: {name}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
