#!/usr/bin/env python3
"""Output comparison of two RTL trees"""

import argparse
import collections
import hashlib
import importlib.util
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tarfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
SIZES = (16, 32)
SIDES = ("ref", "new")

# Logs of unit internals, whose timing a pipeline change moves on purpose
INTERNAL_LOGS = {"carrier.txt", "slips.txt", "fsync_input.txt", "fsync_output.txt",
                 "commits.txt", "slip_counts.txt"}
STATUS_LINE = re.compile(r"^  ([A-Z][A-Z0-9_]+) (.+)$")
CHECKS_LINE = re.compile(r"^(\d+) checks, (\d+) failed$")
ENDINGS = ("TEST PASSED", "TEST FAILED", "watchdog: no end after")


def load_runner():
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


runner = load_runner()


class CompareError(Exception):
    pass


def say(text):
    print(f"compare: {text}", flush=True)


# Trees


def rtl_digest(folder):
    digest = hashlib.sha256()
    files = sorted(path for path in folder.rglob("*") if path.is_file())
    for path in files:
        digest.update(str(path.relative_to(folder)).encode() + b"\0")
        digest.update(path.read_bytes())
    return digest.hexdigest()[:12], len(files)


def git_revision(name):
    result = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--verify", "--quiet",
                             f"{name}^{{commit}}"], capture_output=True, text=True)
    return result.stdout.strip() if result.returncode == 0 else None


def stage_tree(side, source, build):
    """Copy the side's rtl/ and this tree's dv/ into build/trees/side."""
    tree = build / "trees" / side
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)

    # Take rtl/ from a folder, else from a revision of this repository
    folder = pathlib.Path(source)
    if folder.is_dir():
        if not (folder / "rtl" / "chd_top.f").is_file():
            raise CompareError(f"{source} holds no rtl/chd_top.f")
        shutil.copytree(folder / "rtl", tree / "rtl")
        origin = f"folder {folder.resolve()}"
    else:
        commit = git_revision(source)
        if commit is None:
            raise CompareError(f"{source} is neither a folder nor a revision of {ROOT}")
        archive = build / "trees" / f"{side}.tar"
        with open(archive, "wb") as handle:
            subprocess.run(["git", "-C", str(ROOT), "archive", "--format=tar", commit, "rtl"],
                           stdout=handle, check=True)
        with tarfile.open(archive) as bundle:
            bundle.extractall(tree, filter="data")
        archive.unlink()
        origin = f"revision {source} ({commit[:12]})"

    # Simulate every side with one testbench, so that only the RTL differs
    shutil.copytree(ROOT / "dv", tree / "dv", ignore=shutil.ignore_patterns("__pycache__"))
    digest, count = rtl_digest(tree / "rtl")
    say(f"{side}: rtl/ of {origin}, {count} files, digest {digest}")
    return tree, digest


# Runs


def select_tests(names):
    tests = {test["name"]: test for test in runner.read_list(runner.TEST_LIST)}
    chosen = []
    for name in names:
        test = tests.get(name)
        if test is None:
            raise CompareError(f"{name} is not in dv/tests.list")
        if not test["folder"].is_relative_to(ROOT / "dv" / "top"):
            raise CompareError(f"{name} is not a top-level test")
        if test["symbols"] not in SIZES:
            raise CompareError(f"{name} runs at P = {test['symbols']}, only P = 16 and 32 are "
                               "compared")
        chosen.append(test)
    return chosen


def python_env():
    return dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))


def generate(test, folder, timeout):
    """Stimulus of one test, written once for both sides."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    gen = test["folder"] / "gen.py"
    if not gen.is_file():
        say(f"{test['name']}: no gen.py, the testbench plays no generated file")
        return
    args = ["--out", str(folder), "--symbols-per-beat", str(test["symbols"]),
            "--seed", str(test["seed"])]
    with open(folder.parent / "gen.log", "w") as log:
        failure = runner.run_step([sys.executable, "gen.py", *args], test["folder"], log,
                                  timeout, python_env())
    if failure:
        raise CompareError(f"{test['name']}: gen.py {failure}, see {folder.parent / 'gen.log'}")


def run_side(test, side, tree, stimulus, folder, simulator, timeout):
    """Simulate one side on a copy of the stimulus and run the test's checker on it.

    A run that reaches the testbench's verdict or its cycle watchdog is
    compared, whether the test passed or not. A run without either, such as
    a build error, a crash or a time-out, cannot be compared.
    """
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(stimulus, folder)
    staged = dict(test, folder=tree / test["folder"].relative_to(ROOT))
    with open(folder / "run.log", "w") as log:
        simulated = runner.run_step(runner.hook_command(simulator, staged, folder), folder, log,
                                    timeout, python_env())
    text = (folder / "run.log").read_text(errors="replace")
    ended = any(mark in text for mark in ENDINGS)
    if simulated == "time-out" or not ended:
        raise CompareError(f"{test['name']} {side}: the simulation ended without a verdict "
                           f"({simulated or 'exit 0'}), see {folder / 'run.log'}")

    # Run the checker even on a failed simulation, for its figures
    checked = None
    if (test["folder"] / "check.py").is_file():
        args = ["--out", str(folder), "--symbols-per-beat", str(test["symbols"])]
        with open(folder / "run.log", "a") as log:
            failure = runner.run_step([sys.executable, "check.py", *args], test["folder"], log,
                                      timeout, python_env())
        if failure == "time-out":
            raise CompareError(f"{test['name']} {side}: check.py time-out")
        checked = failure is None
        text = (folder / "run.log").read_text(errors="replace")
        if "Traceback (most recent call last)" in text:
            raise CompareError(f"{test['name']} {side}: check.py stopped on an exception, "
                               f"see {folder / 'run.log'}")

    passed = simulated is None and "TEST PASSED" in text and checked is not False
    reasons = [f"simulation {simulated}"] if simulated else []
    reasons += ["watchdog"] if ENDINGS[2] in text else []
    reasons += ["check.py failed"] if checked is False else []
    say(f"{test['name']} {side}: test "
        + ("passed" if passed else "FAILED" + (f" ({', '.join(reasons)})" if reasons else "")))
    return passed


# Records


def read_lines(path):
    if not path.is_file():
        raise CompareError(f"{path} is missing")
    return path.read_text().splitlines()


def split_cycle(lines, path):
    """Cycle and the rest of every line of a log that starts with the cycle."""
    records = []
    for number, line in enumerate(lines, 1):
        cycle, _, rest = line.partition(" ")
        if not cycle.isdigit() or not rest:
            raise CompareError(f"{path}:{number}: cannot parse '{line}'")
        records.append((int(cycle), rest))
    return records


def common_offset(pairs):
    """Most frequent cycle difference new minus ref over aligned records, or None."""
    counts = collections.Counter(new - ref for ref, new in pairs)
    return counts.most_common(1)[0][0] if counts else None


def llr_field(ref, new, symbols):
    """Name the first field of an LLR line that differs."""
    names = ("superframe start", "mode", "data mask")
    ref_words, new_words = ref.split(), new.split()
    for name, first, second in zip(names, ref_words, new_words):
        if first != second:
            return f"{name} {first} against {second}"
    ref_vector, new_vector = int(ref_words[3], 16), int(new_words[3], 16)
    changed = ref_vector ^ new_vector
    index = (changed & -changed).bit_length() - 1
    element = index // 6
    symbol, rest = divmod(element, 8)
    polarization, position = divmod(rest, 4)

    def value(vector):
        field = vector >> (6 * element) & 0x3F
        return field - 64 if field >= 32 else field

    count = sum(1 for item in range(symbols * 8)
                if (changed >> (6 * item)) & 0x3F)
    spread = "the only one in the beat" if count == 1 else f"{count} LLRs differ in the beat"
    return (f"LLR of symbol {symbol}, polarization {'XY'[polarization]}, bit {position}: "
            f"{value(ref_vector)} against {value(new_vector)} ({spread})")


def compare_fec(name, ref_lines, new_lines, symbols):
    """Beats of one LLR file, paired in order. Returns (offset, differences)."""
    ref = split_cycle(ref_lines, name)
    new = split_cycle(new_lines, name)
    pairs = list(zip(ref, new))
    offset = common_offset([(first[0], second[0]) for first, second in pairs])
    differences = []
    if len(ref) != len(new):
        differences.append(f"{name}: {len(ref)} beats in ref, {len(new)} in new")
    payload = [index for index, (first, second) in enumerate(pairs) if first[1] != second[1]]
    timing = [index for index, (first, second) in enumerate(pairs)
              if second[0] - first[0] != offset]
    if payload:
        index = payload[0]
        differences.append(
            f"{name}: {len(payload)} of {len(pairs)} beats differ, the first is beat {index} "
            f"(cycle {ref[index][0]} in ref, {new[index][0]} in new), "
            + llr_field(ref[index][1], new[index][1], symbols))
    if timing:
        index = timing[0]
        differences.append(
            f"{name}: {len(timing)} of {len(pairs)} beats are not {offset:+d} cycles later, "
            f"the first is beat {index} (cycle {ref[index][0]} in ref, {new[index][0]} in new)")
    say(f"  {name}: {len(ref)} beats in ref, {len(new)} in new, offset {offset:+d} cycles"
        if offset is not None else f"  {name}: {len(ref)} beats in ref, {len(new)} in new")
    return offset, differences


def compare_port(name, ref_lines, new_lines):
    """Register accesses in order by their values, and interrupt changes with their own offset."""
    ref = split_cycle(ref_lines, name)
    new = split_cycle(new_lines, name)
    differences = []
    notes = []

    # Accesses: values must match, their cycles follow the testbench's waits
    ref_access = [record for record in ref if record[1][0] in "RW"]
    new_access = [record for record in new if record[1][0] in "RW"]
    if len(ref_access) != len(new_access):
        differences.append(f"{name}: {len(ref_access)} register accesses in ref, "
                           f"{len(new_access)} in new")
    changed = [index for index, (first, second) in enumerate(zip(ref_access, new_access))
               if first[1] != second[1]]
    if changed:
        first, second = ref_access[changed[0]], new_access[changed[0]]
        count = ("1 register access differs" if len(changed) == 1
                 else f"{len(changed)} register accesses differ")
        differences.append(f"{name}: {count}, the first is access {changed[0]}, "
                           f"'{first[1]}' at cycle {first[0]} in ref and '{second[1]}' at cycle "
                           f"{second[0]} in new")
    shifts = collections.Counter(second[0] - first[0]
                                 for first, second in zip(ref_access, new_access))
    notes.append("register accesses: " + (", ".join(
        f"{count} at {shift:+d}" for shift, count in sorted(shifts.items())) or "none")
        + " cycles")

    # Interrupt changes
    ref_irq = [record for record in ref if record[1][0] == "I"]
    new_irq = [record for record in new if record[1][0] == "I"]
    if [record[1] for record in ref_irq] != [record[1] for record in new_irq]:
        differences.append(f"{name}: interrupt changes differ, {len(ref_irq)} in ref, "
                           f"{len(new_irq)} in new")
    else:
        irq_shifts = {second[0] - first[0] for first, second in zip(ref_irq, new_irq)}
        if len(irq_shifts) > 1:
            differences.append(f"{name}: interrupt changes move by {sorted(irq_shifts)} cycles")
        notes.append(f"interrupt changes: {len(ref_irq)}"
                     + (f", offset {irq_shifts.pop():+d} cycles" if len(irq_shifts) == 1 else ""))
    return differences, notes


def run_figures(folder):
    """Figures of one run: result.json, notes.txt, the status report and the verdict."""
    figures = {}
    result = folder / "result.json"
    if result.is_file():
        for key, value in json.loads(result.read_text()).items():
            if isinstance(value, dict):
                for inner, item in value.items():
                    figures[f"{key}.{inner}"] = item
            else:
                figures[key] = value
    notes = folder / "notes.txt"
    if notes.is_file():
        noted = collections.defaultdict(list)
        for line in notes.read_text().splitlines():
            name, value = line.split()
            noted[name].append(int(value))
        for name, values in noted.items():
            figures[f"note {name}"] = values[0] if len(values) == 1 else values
    for line in (folder / "run.log").read_text(errors="replace").splitlines():
        match = STATUS_LINE.match(line)
        if match:
            figures[f"status {match.group(1)}"] = match.group(2)
        match = CHECKS_LINE.match(line)
        if match:
            figures["testbench checks failed"] = int(match.group(2))
        if line.startswith("check: FAIL "):
            figures.setdefault("checker failures", []).append(line[len("check: FAIL "):])
    return figures


def delta(first, second):
    if isinstance(first, list) and isinstance(second, list) and len(first) == len(second):
        return "[" + ", ".join(delta(a, b) for a, b in zip(first, second)) + "]"
    if isinstance(first, (int, float)) and isinstance(second, (int, float)):
        change = second - first
        return f"{change:+.4g}" if isinstance(change, float) else f"{change:+d}"
    return "changed"


def shifted_by(first, second, offset):
    """True when a latency figure moved by the offset and nothing else."""
    if isinstance(first, list) and isinstance(second, list) and len(first) == len(second):
        return all(shifted_by(a, b, offset) for a, b in zip(first, second))
    return (isinstance(first, (int, float)) and isinstance(second, (int, float))
            and second - first == offset)


def compare_test(test, folders, verdicts):
    symbols = test["symbols"]
    ref_folder, new_folder = folders["ref"], folders["new"]
    differences = []
    notes = []

    # Every LLR file of the run, one offset for all
    llr_names = sorted(path.name for path in ref_folder.glob("*llr.txt"))
    if not llr_names and (test["folder"] / "check.py").is_file():
        raise CompareError(f"{test['name']}: the run wrote no LLR file")
    offsets = []
    for name in llr_names:
        offset, found = compare_fec(name, read_lines(ref_folder / name),
                                    read_lines(new_folder / name), symbols)
        differences += found
        if offset is not None:
            offsets.append(offset)
    offset = offsets[0] if offsets else None
    if len(set(offsets)) > 1:
        differences.append(f"the LLR files move by different offsets {offsets}")

    # Control port
    port_names = sorted(path.name for path in ref_folder.glob("*axil.txt"))
    if not port_names:
        raise CompareError(f"{test['name']}: the run wrote no axil.txt, a harness without the "
                           "control port log")
    for name in port_names:
        found, port_notes = compare_port(name, read_lines(ref_folder / name),
                                         read_lines(new_folder / name))
        differences += found
        for line in port_notes:
            say(f"  {name}: {line}")

    # Other files the testbench wrote, such as captures, must match exactly
    stimulus = {path.name for path in (ref_folder.parent / "stimulus").iterdir()}
    known = set(llr_names) | set(port_names) | {"run.log", "result.json", "notes.txt"}
    for path in sorted(ref_folder.iterdir()):
        if path.name in stimulus or path.name in known or not path.is_file():
            continue
        other = new_folder / path.name
        if not other.is_file():
            differences.append(f"{path.name}: written in ref only")
            continue
        if path.read_bytes() == other.read_bytes():
            notes.append(f"{path.name}: equal")
            continue
        ref_text, new_text = read_lines(path), read_lines(other)
        line = next((index for index, (a, b) in enumerate(zip(ref_text, new_text)) if a != b),
                    min(len(ref_text), len(new_text)))
        if path.name in INTERNAL_LOGS:
            notes.append(f"{path.name}: differs from line {line + 1}, not judged, a log of "
                         "unit internals")
        else:
            differences.append(f"{path.name}: differs from line {line + 1}")
    extra = {path.name for path in new_folder.iterdir()} - {path.name for path in
                                                            ref_folder.iterdir()}
    for name in sorted(extra):
        differences.append(f"{name}: written in new only")

    # Figures the test reports
    ref_figures, new_figures = run_figures(ref_folder), run_figures(new_folder)
    figure_lines = []
    for key in sorted(set(ref_figures) | set(new_figures)):
        first, second = ref_figures.get(key), new_figures.get(key)
        if first == second:
            continue
        if key.startswith("latency") and offset is not None and shifted_by(first, second, offset):
            figure_lines.append(f"{key}: {first} in ref, {second} in new, the offset")
            continue
        figure_lines.append(f"{key}: {first} in ref, {second} in new ({delta(first, second)})")
        differences.append(f"figure {key} differs")
    if verdicts["ref"] != verdicts["new"]:
        differences.append(f"the test {'passes' if verdicts['ref'] else 'fails'} on ref and "
                           f"{'passes' if verdicts['new'] else 'fails'} on new")

    for line in notes:
        say(f"  {line}")
    for line in figure_lines:
        say(f"  figure {line}")
    return offset, differences


def describe(offset):
    return "no LLR beats" if offset is None else f"offset {offset:+d} cycles"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ref", required=True, help="git revision or folder with rtl/")
    parser.add_argument("--new", required=True, help="folder with rtl/, or a git revision")
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--allow-change", action="store_true")
    parser.add_argument("--timeout", type=int, default=3600)
    options = parser.parse_args()

    simulator = os.environ.get("CHD_SIM_RUN")
    if not simulator:
        sys.exit("compare: CHD_SIM_RUN is not set; run through make compare")
    build = pathlib.Path(options.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    try:
        tests = select_tests(options.tests)
        trees = {}
        digests = {}
        for side, source in zip(SIDES, (options.ref, options.new)):
            trees[side], digests[side] = stage_tree(side, source, build)
        if digests["ref"] == digests["new"]:
            say("both rtl/ trees hold the same files")

        summary = {}
        for test in tests:
            name = test["name"]
            folder = build / name
            say(f"{name}: generating the stimulus once, seed {test['seed']}, "
                f"P = {test['symbols']}")
            generate(test, folder / "stimulus", options.timeout)
            verdicts = {}
            for side in SIDES:
                say(f"{name}: simulating {side}")
                verdicts[side] = run_side(test, side, trees[side], folder / "stimulus",
                                          folder / side, simulator, options.timeout)
            say(f"{name}: comparing")
            offset, differences = compare_test(test, {side: folder / side for side in SIDES},
                                               verdicts)
            for line in differences:
                say(f"  DIFFERS {line}")
            state = "differs" if differences else "identical"
            say(f"{name}: {state}, {describe(offset)}")
            summary[name] = {"state": state, "offset": offset, "differences": differences,
                             "verdicts": verdicts}
    except CompareError as error:
        say(f"ERROR {error}")
        sys.exit(2)

    (build / "compare.json").write_text(json.dumps(summary, indent=1))
    differing = [name for name, entry in summary.items() if entry["state"] == "differs"]
    for name, entry in summary.items():
        say(f"{entry['state']:9s} {name}, {describe(entry['offset'])}")
    offsets = sorted({entry["offset"] for entry in summary.values() if entry["offset"] is not None})
    if len(offsets) > 1:
        say(f"the tests moved by different offsets, {', '.join(f'{o:+d}' for o in offsets)} cycles")
    say(f"{len(summary) - len(differing)} of {len(summary)} tests identical after a constant "
        "offset")
    if differing and not options.allow_change:
        sys.exit(1)
    if differing:
        say("the differences are allowed by --allow-change")


if __name__ == "__main__":
    main()
