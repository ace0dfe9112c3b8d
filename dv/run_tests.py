#!/usr/bin/env python3
"""Test runner"""

import argparse
import concurrent.futures
import os
import pathlib
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TEST_LIST = ROOT / "dv" / "tests.list"
# Lists of tests that make test leaves to other targets
SET_ASIDE = {
    "size_twins.txt": "make test-sizes",
    "long_tests.txt": "make test-long",
}
# Seconds of each test in a whole run, for the order of a run with no times of its own
SECONDS = ROOT / "dv" / "test_seconds.txt"


def read_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 5 or words[4] not in ("run", "known"):
            sys.exit(f"{path.name}:{number}: cannot parse '{line}'")
        tests.append({
            "name": words[0],
            "folder": ROOT / words[1],
            "seed": int(words[2]),
            "symbols": int(words[3]),
            "state": words[4],
            "features": words[5].split(",") if len(words) > 5 else [],
        })
    return tests


def descendants(parent):
    """Process ids below the given one, from the parent links in /proc."""
    children = {}
    for entry in pathlib.Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    found = []
    waiting = [parent]
    while waiting:
        below = children.get(waiting.pop(), [])
        found += below
        waiting += below
    return found


# A step's time limit counts its own processor time, so that a step waiting behind other
# work at a lower priority never runs out. A step that gains under a second of processor
# time in STALL_SECONDS, or runs WALL_FACTOR times its limit, counts as hung as well
STALL_SECONDS = 1200
WALL_FACTOR = 4
CHECK_SECONDS = 5


def tree_seconds(parent):
    """Processor seconds so far of a process and every process below it, reaped ones included."""
    total = 0
    for member in [parent, *descendants(parent)]:
        try:
            fields = pathlib.Path(f"/proc/{member}/stat").read_text().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        total += sum(int(value) for value in fields[11:15])
    return total / os.sysconf("SC_CLK_TCK")


def run_step(command, cwd, log, timeout, env, usage=None, peaks=None):
    """Run one step into the log; add its processor seconds to usage and its peak memory to peaks."""
    log.write(f"$ {' '.join(map(str, command))}\n")
    log.flush()
    start = time.time()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, env=env)

    # Reap the step with wait4, which also gives the processor time of everything it ran
    checked = start
    progress = (start, 0.0)
    while True:
        pid, status, resources = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        time.sleep(0.05)
        now = time.time()
        if now - checked < CHECK_SECONDS:
            continue
        checked = now
        used = tree_seconds(process.pid)
        if used >= progress[1] + 1:
            progress = (now, used)
        reason = None
        if used > timeout:
            reason = f"time-out after {used:.0f} s of processor time"
        elif now - progress[0] > STALL_SECONDS:
            reason = f"time-out, under 1 s of processor time in the last {STALL_SECONDS} s"
        elif now - start > WALL_FACTOR * timeout:
            reason = f"time-out after {now - start:.0f} s of wall time"
        if reason:
            # End what the step started as well, such as the compiler under a build
            for pid in [process.pid, *descendants(process.pid)]:
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            _, status, resources = os.wait4(process.pid, 0)
            process.returncode = -9
            log.write(f"{reason}\n")
            return "time-out"
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = resources.ru_utime + resources.ru_stime
    if usage is not None:
        usage.append(seconds)
    if peaks is not None:
        peaks.append(resources.ru_maxrss / 1e6)
    log.write(f"step took {time.time() - start:.1f} s, {seconds:.1f} s of processor time, "
              f"{resources.ru_maxrss / 1e6:.2f} GB peak\n")
    return None if process.returncode == 0 else f"exit {process.returncode}"


def hook_command(simulator, test, out):
    return [simulator, str(test["folder"] / "test.f"), str(test["symbols"]), str(out),
            str(test["seed"]), *test["features"]]


def run_test(test, build, simulate, timeout, drop=False):
    """Generate, simulate and check one test; simulate is a hook path or a command builder.

    With drop, a passing test deletes its large data after check.py has read it.
    """
    if isinstance(simulate, str):
        simulate = lambda out, hook=simulate: hook_command(hook, test, out)  # noqa: E731
    out = build / test["name"]
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    start = time.time()
    usage = []
    folder = test["folder"]
    args = ["--out", str(out), "--symbols-per-beat", str(test["symbols"])]
    failure = None
    with open(out / "run.log", "w") as log:
        if not (folder / "test.f").is_file():
            failure = "no test.f"
        if failure is None and (folder / "gen.py").is_file():
            step = run_step([sys.executable, "gen.py", *args, "--seed", str(test["seed"])],
                            folder, log, timeout, env, usage)
            failure = step and f"gen.py {step}"
        if failure is None:
            step = run_step(simulate(out), out, log, timeout, env, usage)
            failure = step and f"simulation {step}"
        if failure is None and (folder / "check.py").is_file():
            step = run_step([sys.executable, "check.py", *args], folder, log, timeout, env, usage)
            failure = step and f"check.py {step}"
    test["processor_seconds"] = sum(usage)
    text = (out / "run.log").read_text(errors="replace")
    if failure is None and "TEST PASSED" not in text:
        failure = "no TEST PASSED line"

    # Keep every file of a failing test
    test["bytes"] = folder_bytes(out)
    test["kept_bytes"] = test["bytes"]
    if failure is None and drop:
        test["kept_bytes"] -= drop_data(out)
        with open(out / "run.log", "a") as log:
            log.write(f"kept {test['kept_bytes'] / 1e6:.1f} MB of {test['bytes'] / 1e6:.1f} MB\n")
    return test, failure, time.time() - start


def read_set_aside(path, tests):
    """Names of the tests in one list that make test leaves out, or None without the file."""
    if not path.is_file():
        return None
    names = set()
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            names.add(words[0])
    unknown = names - {test["name"] for test in tests}
    if unknown:
        sys.exit(f"{path.name} names tests that are not in the test list: {' '.join(sorted(unknown))}")
    return names


# Data that check.py has read; a passing test drops it and keeps its log and results
LARGE_SUFFIXES = {".hex", ".npy", ".npz", ".vcd", ".fst", ".bin", ".raw"}
LARGE_BYTES = 1 << 18
KEEP_NAMES = {"run.log", "result.json", "notes.txt"}


def folder_bytes(folder):
    return sum(path.stat().st_size for path in folder.rglob("*") if path.is_file())


def drop_data(folder):
    """Delete the samples, waveforms and other large files of a passing test."""
    dropped = 0
    for path in folder.rglob("*"):
        if not path.is_file() or path.name in KEEP_NAMES:
            continue
        size = path.stat().st_size
        if path.suffix in LARGE_SUFFIXES or size > LARGE_BYTES:
            path.unlink()
            dropped += size
    return dropped


def read_times(path):
    """Seconds and processor seconds of each test in the last run into this folder."""
    times = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 3:
                times[words[0]] = (float(words[1]), float(words[2]))
    return times


def write_times(path, times):
    with open(path, "w") as out:
        for name, (seconds, processor) in sorted(times.items()):
            out.write(f"{name} {seconds:.1f} {processor:.1f}\n")


def read_recorded(path):
    """Seconds of each test in the whole run that test_seconds.py read."""
    recorded = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) == 2:
                recorded[words[0]] = float(words[1])
    return recorded


def expected_seconds(test, times, recorded):
    """Last run's time, the recorded one, or a guess that puts the top level and large sizes first."""
    if test["name"] in times:
        return times[test["name"]][0]
    if test["name"] in recorded:
        return recorded[test["name"]]
    top_level = test["folder"].is_relative_to(ROOT / "dv" / "top")
    return (1000.0 if top_level else 0.0) + test["symbols"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--list", default=str(TEST_LIST))
    parser.add_argument("--leave", nargs="*", default=[], choices=sorted(SET_ASIDE),
                        help="leave out the tests of these lists in dv/")
    parser.add_argument("--from", dest="source", choices=sorted(SET_ASIDE),
                        help="run only the tests of this list in dv/")
    parser.add_argument("--keep", action="store_true",
                        help="keep the data files of passing tests")
    options = parser.parse_args()

    simulator = os.environ.get("CHD_SIM_RUN")
    if not simulator:
        sys.exit("CHD_SIM_RUN is not set; run through make")
    tests = read_list(pathlib.Path(options.list))
    listed = list(tests)
    if options.only:
        unknown = set(options.only) - {t["name"] for t in tests}
        if unknown:
            sys.exit(f"not in the test list: {' '.join(sorted(unknown))}")
        tests = [t for t in tests if t["name"] in options.only]
    for name in options.leave:
        names = read_set_aside(ROOT / "dv" / name, listed)
        if names is None:
            print(f"tests: no dv/{name}, so its tests run here", flush=True)
            continue
        print(f"leaving out the {len(names)} tests of {name} ({SET_ASIDE[name]})", flush=True)
        tests = [t for t in tests if t["name"] not in names]
    if options.source:
        names = read_set_aside(ROOT / "dv" / options.source, listed)
        if names is None:
            sys.exit(f"tests: no dv/{options.source}")
        if not names:
            print(f"tests: dv/{options.source} names no test")
            sys.exit(0)
        print(f"running only the {len(names)} tests of {options.source}", flush=True)
        tests = [t for t in tests if t["name"] in names]
    if not tests:
        sys.exit("no test selected")

    build = pathlib.Path(options.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    times = read_times(build / "times.txt")
    recorded = read_recorded(SECONDS)
    tests.sort(key=lambda t: expected_seconds(t, times, recorded), reverse=True)
    print(f"running {len(tests)} tests, {options.jobs} at a time, longest first", flush=True)
    passed, failed, known_failed, unexpected_pass = [], [], [], []
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        jobs = [pool.submit(run_test, t, build, simulator, options.timeout, not options.keep)
                for t in tests]
        for job in concurrent.futures.as_completed(jobs):
            test, failure, seconds = job.result()
            times[test["name"]] = (seconds, test.get("processor_seconds", 0.0))
            tag = "known issue" if test["state"] == "known" else ""
            if failure is None:
                passed.append(test)
                if test["state"] == "known":
                    unexpected_pass.append(test)
                print(f"PASS  {test['name']} ({seconds:.0f} s, {test['bytes'] / 1e6:.0f} MB written) {tag}",
                      flush=True)
            else:
                (known_failed if test["state"] == "known" else failed).append(test)
                print(f"FAIL  {test['name']} ({seconds:.0f} s) {failure} {tag}"
                      f" log: {build / test['name'] / 'run.log'}", flush=True)

    write_times(build / "times.txt", times)
    processor = sum(t.get("processor_seconds", 0.0) for t in tests)
    print(f"tests: {time.time() - start:.0f} s, {processor:.0f} s of processor time")
    written = sum(t.get("bytes", 0) for t in tests)
    kept = sum(t.get("kept_bytes", 0) for t in tests)
    print(f"tests: {written / 1e6:.0f} MB written, {kept / 1e6:.0f} MB kept, "
          f"largest written {max((t.get('bytes', 0) for t in tests), default=0) / 1e6:.0f} MB")
    for test in known_failed:
        print(f"known issue, still failing: {test['name']}")
    for test in unexpected_pass:
        print(f"known issue now passing, update the list: {test['name']}")
    for test in failed:
        print(f"unexpected failure: {test['name']}")
    print(f"tests: {len(passed)} passed, {len(failed) + len(known_failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
