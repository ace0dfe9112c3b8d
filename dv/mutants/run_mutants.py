#!/usr/bin/env python3
"""Mutant runner"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
KILLING = ("simulation exit", "check.py exit", "no TEST PASSED")
PROOF = re.compile(r"^proved:\s*(\S+\.eqy)")


def load_rows():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def prepare_copy(row, build):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    for folder in ("rtl", "dv", "tools", "doc", "sw"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)

    # Follow the line if edits above it moved it or spacing changed, nearest copy first
    wanted = " ".join(row["old"].split())
    places = [n for n, text in enumerate(lines) if " ".join(text.split()) == wanted]
    if not places:
        return None
    index = min(places, key=lambda n: abs(n - (int(row["line"]) - 1)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return copy


def run_proof(row, copy, build, eqy_file, jobs, timeout):
    # Link the original tree as gold and the mutated copy as gate, as the eqy file expects
    folder = build / row["id"] / "equiv"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    (folder / "gold").symlink_to(ROOT)
    (folder / "gate").symlink_to(copy)
    config = ROOT / eqy_file
    if not config.is_file():
        return f"proof file {eqy_file} missing"
    command = ["eqy", "-f", "-j", str(jobs), "-d", "work", str(config)]
    print(f"{row['id']}: proving with {eqy_file}", flush=True)
    try:
        with open(folder / "eqy.log", "w") as log:
            result = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except FileNotFoundError:
        return "proof not run, eqy not found"
    except subprocess.TimeoutExpired:
        return f"proof timed out after {timeout} s"
    text = (folder / "eqy.log").read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)

    # Only an eqy pass counts, with every partition proved
    if result.returncode == 0 and done and done[-1] == ("PASS", "0") \
            and (folder / "work" / "PASS").exists():
        return "proved equivalent"
    status = done[-1][0] if done else f"no result, exit {result.returncode}"
    return f"proof {status.lower()} (see {folder.relative_to(build)}/eqy.log)"


def run_row(row, build, tests, options):
    copy = prepare_copy(row, build)
    if copy is None:
        return row, "line gone"
    proof = PROOF.match(row.get("waiver", "").strip())
    if proof:
        return row, run_proof(row, copy, build, proof.group(1), options.eqy_jobs,
                              options.eqy_timeout)
    sys.path.insert(0, str(copy / "dv"))
    import run_tests  # noqa: E402  (the copy's runner, loaded once per process)
    simulator = os.environ["CHD_SIM_RUN"]
    outcome = "survived"
    for name in row["test"].split(","):
        test = next((t for t in tests if t["name"] == name), None)
        if test is None:
            return row, f"test {name} not in the list"
        test = dict(test, folder=copy / test["folder"].relative_to(ROOT))

        # Build first, so that a build error is never counted as a kill
        scratch = build / row["id"] / f"build_{name}"
        scratch.mkdir(parents=True, exist_ok=True)
        built = subprocess.run([simulator, str(test["folder"] / "test.f"), str(test["symbols"]),
                                str(scratch), str(test["seed"]), "build_only"], cwd=scratch,
                               capture_output=True)
        if built.returncode != 0:
            return row, "no build"
        _, failure, _ = run_tests.run_test(test, build / row["id"] / "run", simulator, 900)
        if failure is None:
            continue
        if failure.startswith(KILLING):
            return row, f"killed by {name}"
        outcome = failure
    return row, outcome


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--ci", action="store_true")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--eqy-jobs", type=int, default=2)
    parser.add_argument("--eqy-timeout", type=int, default=1800)
    options = parser.parse_args()

    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests
    tests = run_tests.read_list(run_tests.TEST_LIST)
    rows = load_rows()
    if options.ci:
        units = set(CI_UNITS.read_text().split()) if CI_UNITS.exists() else set()
        rows = [r for r in rows if r["unit"] in units]
        print(f"mutants: units in CI: {' '.join(sorted(units)) or 'none'}")
    if options.only:
        rows = [r for r in rows if r["id"] in options.only]
    if not rows:
        print("mutants: no rows selected, 0 run")
        return
    build = pathlib.Path(options.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    print(f"mutants: running {len(rows)} deliberate test bugs", flush=True)
    bad = []
    known = []
    proved = []
    with concurrent.futures.ProcessPoolExecutor(options.jobs) as pool:
        jobs = [pool.submit(run_row, r, build, tests, options) for r in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, outcome = job.result()
            note = row.get("waiver", "").strip()
            killed = outcome.startswith("killed")
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} -> {outcome}"
                  f"{' (' + note + ')' if note and not killed else ''}", flush=True)
            if killed:
                continue

            # A proof counts only when eqy passed, whatever the row's reason says
            if PROOF.match(note):
                if outcome == "proved equivalent":
                    proved.append(row["id"])
                else:
                    bad.append(row["id"])

            # A survivor listed as a known issue is reported, a waived one accepted
            elif note.startswith("known:") and outcome == "survived":
                known.append(row["id"])
            elif not note or note.startswith("known:"):
                bad.append(row["id"])
    for row_id in sorted(known):
        print(f"mutants: known issue, survivor awaiting a test or a proof: {row_id}")
    waived = len(rows) - len(bad) - len(known) - len(proved)
    print(f"mutants: {waived} killed or waived, {len(proved)} proved equivalent, "
          f"{len(known)} known survivors, {len(bad)} not")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
