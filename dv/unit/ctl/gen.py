#!/usr/bin/env python3
"""Register table for the control unit test, read from the interface specification."""

import argparse
import pathlib
import re

DOC = pathlib.Path(__file__).resolve().parents[3] / "doc" / "interface.rst"
SKEW_BASE = 0x0120
SKEW_LANES = 4
SKEW_TAPS = 8
SKEW_UNITY_TAP = 3
SKEW_UNITY = 256


def table_rows(text):
    rows, table, inside = [], [], False
    for line in text.splitlines() + [""]:
        if line.strip().startswith(".. list-table::"):
            inside, table = True, []
            continue
        if inside and line and not line.startswith("   "):
            inside = False
            if table and table[0][0] == "Address":
                rows.extend(table[1:])
            continue
        if inside:
            if line.startswith("   * - "):
                table.append([line[7:].strip()])
            elif line.startswith("     - "):
                table[-1].append(line[7:].strip())
    return rows


def number(text, symbols):
    text = text.replace(",", "")
    if text == "P":
        return symbols
    return int(text, 16) if text.startswith("0x") else int(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    for address, register, bits, field, access, reset, _ in table_rows(DOC.read_text()):
        match = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
        high = int(match.group(1))
        low = int(match.group(2) or high)
        if register == "FE_SKEW_TAP":
            for lane in range(SKEW_LANES):
                for tap in range(SKEW_TAPS):
                    value = SKEW_UNITY if tap == SKEW_UNITY_TAP else 0
                    where = SKEW_BASE + 32 * lane + 4 * tap
                    lines.append(f"{where:04x} {high} {low} {access} {value:x} {register}_{lane}_{tap} {field}")
            continue
        value = number(reset, args.symbols_per_beat)
        lines.append(f"{int(address, 16):04x} {high} {low} {access} {value:x} {register} {field}")
    (out / "regs.txt").write_text("\n".join(lines) + "\n")
    print(f"gen.py: wrote {len(lines)} register fields to {out / 'regs.txt'}")


if __name__ == "__main__":
    main()
