#!/usr/bin/env python3
"""Test runner"""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TEST_LIST = ROOT / "dv" / "tests.list"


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


def run_step(command, cwd, log, timeout, env):
    log.write(f"$ {' '.join(map(str, command))}\n")
    log.flush()
    try:
        result = subprocess.run(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        log.write(f"time-out after {timeout} s\n")
        return "time-out"
    return None if result.returncode == 0 else f"exit {result.returncode}"


def hook_command(simulator, test, out):
    return [simulator, str(test["folder"] / "test.f"), str(test["symbols"]), str(out),
            str(test["seed"]), *test["features"]]


def run_test(test, build, simulate, timeout):
    """Generate, simulate and check one test; simulate is a hook path or a command builder."""
    if isinstance(simulate, str):
        simulate = lambda out, hook=simulate: hook_command(hook, test, out)  # noqa: E731
    out = build / test["name"]
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    start = time.time()
    folder = test["folder"]
    args = ["--out", str(out), "--symbols-per-beat", str(test["symbols"])]
    failure = None
    with open(out / "run.log", "w") as log:
        if not (folder / "test.f").is_file():
            failure = "no test.f"
        if failure is None and (folder / "gen.py").is_file():
            step = run_step([sys.executable, "gen.py", *args, "--seed", str(test["seed"])],
                            folder, log, timeout, env)
            failure = step and f"gen.py {step}"
        if failure is None:
            step = run_step(simulate(out), out, log, timeout, env)
            failure = step and f"simulation {step}"
        if failure is None and (folder / "check.py").is_file():
            step = run_step([sys.executable, "check.py", *args], folder, log, timeout, env)
            failure = step and f"check.py {step}"
    text = (out / "run.log").read_text(errors="replace")
    if failure is None and "TEST PASSED" not in text:
        failure = "no TEST PASSED line"
    return test, failure, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--list", default=str(TEST_LIST))
    options = parser.parse_args()

    simulator = os.environ.get("CHD_SIM_RUN")
    if not simulator:
        sys.exit("CHD_SIM_RUN is not set; run through make")
    tests = read_list(pathlib.Path(options.list))
    if options.only:
        unknown = set(options.only) - {t["name"] for t in tests}
        if unknown:
            sys.exit(f"not in the test list: {' '.join(sorted(unknown))}")
        tests = [t for t in tests if t["name"] in options.only]
    if not tests:
        sys.exit("no test selected")

    build = pathlib.Path(options.build).resolve()
    print(f"running {len(tests)} tests, {options.jobs} at a time", flush=True)
    passed, failed, known_failed, unexpected_pass = [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        jobs = [pool.submit(run_test, t, build, simulator, options.timeout) for t in tests]
        for job in concurrent.futures.as_completed(jobs):
            test, failure, seconds = job.result()
            tag = "known issue" if test["state"] == "known" else ""
            if failure is None:
                passed.append(test)
                if test["state"] == "known":
                    unexpected_pass.append(test)
                print(f"PASS  {test['name']} ({seconds:.0f} s) {tag}", flush=True)
            else:
                (known_failed if test["state"] == "known" else failed).append(test)
                print(f"FAIL  {test['name']} ({seconds:.0f} s) {failure} {tag}"
                      f" log: {build / test['name'] / 'run.log'}", flush=True)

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
