# Each invariant checker fired after its own fault and none before

import argparse
import pathlib
import re
import sys

# Probe step as the testbench prints it, and what must fire after it
EXPECTED = (
    ("phase continuity", "a_beat_continuity"),
    ("LLR sign", "llr: sign of symbol"),
    ("symbol count", "a_symbols_conserved"),
)

CHECKER_LINE = re.compile(r"_chk\.sv:\d+|a_[a-z_]+\b|^\s*(llr|chain|chd_[a-z]+):")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=128)
    args = parser.parse_args()
    log = pathlib.Path(args.out) / "sim.log"
    if not log.exists():
        sys.exit("check: no simulation log %s" % log)
    lines = log.read_text(errors="replace").splitlines()

    # Split the log at the probe steps
    sections = {"before": []}
    current = "before"
    for line in lines:
        match = re.search(r"probe: ([a-zA-Z ]+?)(,|$)", line)
        if match:
            current = match.group(1).strip()
            sections.setdefault(current, [])
            continue
        sections[current].append(line)

    failures = []
    if "end" not in sections:
        failures.append("the testbench did not reach the end of the probe")
    early = [line for line in sections["before"] + sections.get("start", [])
             if CHECKER_LINE.search(line)]
    print("check: %d checker messages before the first fault" % len(early))
    if early:
        failures.append("a checker fired before any fault, first: %s" % early[0].strip())
    for step, wanted in EXPECTED:
        hits = [line for line in sections.get(step, []) if wanted in line]
        print("check: %d messages with '%s' after the %s fault" % (len(hits), wanted, step))
        if not hits:
            failures.append("nothing with '%s' after the %s fault" % (wanted, step))

    for failure in failures:
        print("check: FAIL %s" % failure)
    if failures:
        raise SystemExit(1)
    print("check: passed")


if __name__ == "__main__":
    main()
