#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import pathlib
import subprocess
import sys

from mutate import is_candidate, line_class, mutate

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]
TITLE = ("# Deliberate test bugs (mutants). Each row is applied to a copy of the tree by "
         "run_mutants.py, never to the product. A row whose last column begins with proved: "
         "is checked by the equivalence proof it names instead of the tests.")


def candidates(unit, wanted):
    rows = []
    for path in sorted((ROOT / "rtl").glob(f"chd_{unit}*.sv")):
        lines = path.read_text().splitlines()
        # Skip generated constant tables
        if any("generated" in line.lower() for line in lines[:3]):
            continue
        for number, text in enumerate(lines, 1):
            if is_candidate(text) and line_class(text) == wanted:
                rows.append(f"{path.relative_to(ROOT)}:{number}")
    return rows


def shuffle(lines, count, seed):
    # Draw with shuf from a fixed random source so a draw can be repeated
    source = f"<(yes {seed})"
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--control", type=int, default=2)
    parser.add_argument("--datapath", type=int, default=1)
    parser.add_argument("--seed", default="changhua")
    options = parser.parse_args()

    existing = TABLE.read_text().splitlines() if TABLE.exists() else [TITLE, "\t".join(COLUMNS)]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing[2:] if r.strip()}
    next_id = 1 + max((int(r.split("\t")[0][1:]) for r in existing[2:] if r.strip()), default=0)
    added = []
    for wanted, count in (("control", options.control), ("datapath", options.datapath)):
        pool = [c for c in candidates(options.unit, wanted) if tuple(c.split(":")) not in taken]
        if len(pool) < count:
            sys.exit(f"draw: only {len(pool)} {wanted} lines in chd_{options.unit}")
        for place in shuffle(pool, count, f"{options.seed}-{options.unit}-{wanted}"):
            file, number = place.split(":")
            text = (ROOT / file).read_text().splitlines()[int(number) - 1]
            row = [f"M{next_id:02d}", options.unit, file, number, wanted, text.strip(),
                   mutate(text).strip(), options.test, ""]
            added.append("\t".join(row))
            next_id += 1
    TABLE.write_text("\n".join(existing + added) + "\n")
    for row in added:
        print("drawn:", row)


if __name__ == "__main__":
    main()
