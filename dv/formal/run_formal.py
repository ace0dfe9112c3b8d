#!/usr/bin/env python3
"""Formal proof runner"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent

# Proof tasks: sby file, task, expected result
PROOFS = [
    ("tr_gearbox.sby", "p2", "pass"),
    ("tr_gearbox.sby", "p4", "pass"),
    ("tr_gearbox.sby", "p16", "pass"),
    ("cfg_commit.sby", "in_domain", "pass"),
    ("cfg_commit.sby", "out_domain", "pass"),
    ("mon_hist.sby", "prove", "pass"),
    ("mon_capture.sby", "safety", "pass"),
    ("mon_capture.sby", "progress", "pass"),
    ("ctl_axil.sby", None, "pass"),
]

# Unit tests that run the simulation twins of the proved properties
TWIN_TESTS = ["tr_gearbox", "tr_gearbox_p32", "mon", "mon_p32", "ctl", "ctl_p32",
              "mimo_commit", "fsync_commit"]


def run_proof(sby, task, build, timeout):
    name = sby.removesuffix(".sby") + (f"_{task}" if task else "")
    workdir = build / name
    command = ["sby", "-f", "-d", str(workdir), sby] + ([task] if task else [])
    log = build / f"{name}.log"
    try:
        with open(log, "w") as handle:
            subprocess.run(command, cwd=HERE, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=timeout)
    except subprocess.TimeoutExpired:
        return name, "TIMEOUT", ""
    text = log.read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    status = done[-1] if done else "ERROR"
    detail = ""
    failed = re.findall(r"failed assertion (\S+)", text)
    if failed:
        detail = "failed: " + ", ".join(sorted(set(failed)))
    elif "successful proof by k-induction" in text:
        detail = "unbounded, k-induction"
    elif status == "PASS" and "engine_0 (abc pdr)" in text:
        detail = "unbounded, pdr"
    elif status == "PASS":
        steps = re.findall(r"Checking assertions in step (\d+)", text)
        detail = f"bounded, depth {int(steps[-1]) + 1}" if steps else "bounded"
    return name, status, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--no-sim", action="store_true")
    options = parser.parse_args()

    build = pathlib.Path(options.build).resolve()
    (build / "sby").mkdir(parents=True, exist_ok=True)

    # Run the proofs, a few at a time
    print(f"formal: {len(PROOFS)} proof tasks, {options.jobs} at a time", flush=True)
    failures = []
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        jobs = {pool.submit(run_proof, sby, task, build / "sby", options.timeout): expected
                for sby, task, expected in PROOFS}
        for job in concurrent.futures.as_completed(jobs):
            expected = jobs[job]
            name, status, detail = job.result()
            if expected == "known":
                note = "known issue" if status == "FAIL" else "known issue, now " + status
                if status not in ("FAIL", "PASS"):
                    failures.append(name)
            else:
                note = ""
                if status != "PASS":
                    failures.append(name)
            print(f"{status:7} {name} {detail} {note}".rstrip(), flush=True)

    # Run the simulation twins through the simulator hook
    if not options.no_sim:
        base_hook = os.environ.get("CHD_SIM_RUN")
        if not base_hook:
            sys.exit("CHD_SIM_RUN is not set; run through make")
        env = dict(os.environ, CHD_SIM_RUN=str(HERE / "sim_props.sh"),
                   CHD_FORMAL_BASE_HOOK=base_hook)
        print(f"formal: simulation twins in {len(TWIN_TESTS)} unit tests", flush=True)
        result = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"),
                                 "--build", str(build / "twins"), "--jobs", str(options.jobs),
                                 "--only", *TWIN_TESTS], env=env)
        if result.returncode != 0:
            failures.append("simulation twins")

    if failures:
        print("formal: failed: " + " ".join(failures))
        sys.exit(1)
    print("formal: every proof passed")


if __name__ == "__main__":
    main()
