#!/usr/bin/env python3
"""File list of a top-level test on the units' synthesized netlists"""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
UNITS = ["fe", "cdc", "tr", "mimo", "foe", "cpr", "fsync", "llr", "mon", "ctl"]


def read_list(path):
    """Expand a file list with its -F includes, relative to each list's folder"""
    files = []
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "-F":
            files.append(("list", (path.parent / words[1]).resolve()))
        else:
            files.append(("file", (path.parent / words[0]).resolve()))
    return files


def flatten(path):
    out = []
    for kind, item in read_list(path):
        out.extend(flatten(item) if kind == "list" else [item])
    return out


def prefix_modules(text, unit):
    """Give each inner module of a unit netlist the unit's name in front"""
    top = f"chd_{unit}"
    names = set(re.findall(r"^module\s+([\w$]+)", text, re.M)) - {top}

    # Rename definitions and instances in one pass over the text
    def rename(match):
        name = match.group(2)
        return match.group(1) + (f"{top}__{name}" if name in names else name)

    pattern = re.compile(r"^([ \t]*(?:module[ \t]+)?)([\w$]+)(?=[\s#(;])", re.M)
    return pattern.sub(rename, text), len(names)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlists", required=True, help="folder of make synth")
    parser.add_argument("--symbols-per-beat", type=int, required=True)
    parser.add_argument("--hierarchy", required=True)
    parser.add_argument("--test", required=True, help="test folder with its test.f")
    parser.add_argument("--out", required=True)
    parser.add_argument("--rtl-units", nargs="*", default=[],
                        help="units that stay RTL, for a run that does not fit in memory")
    args = parser.parse_args()
    unknown = set(args.rtl_units) - set(UNITS)
    if unknown:
        sys.exit(f"gate-top: unknown units {sorted(unknown)}")
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    netlists = pathlib.Path(args.netlists).resolve()

    # Copy each netlist with its inner modules renamed
    netlist_files = []
    for unit in UNITS:
        if unit in args.rtl_units:
            print(f"gate-top: chd_{unit} stays RTL")
            continue
        source = netlists / f"chd_{unit}_p{args.symbols_per_beat}_{args.hierarchy}.v"
        if not source.is_file():
            sys.exit(f"gate-top: no netlist {source}")
        text, renamed = prefix_modules(source.read_text(), unit)
        target = out / f"chd_{unit}.v"
        target.write_text(text)
        netlist_files.append(target)
        print(f"gate-top: chd_{unit} from {source.name}, {renamed} inner modules renamed")

    # Take the top's RTL with the size left off the unit instances, which the netlists fix
    top_text = (ROOT / "rtl" / "chd_top.sv").read_text()
    gate_units = [unit for unit in UNITS if unit not in args.rtl_units]
    top_text, count = re.subn(r"\b(chd_(?:" + "|".join(gate_units) + r"))\s*#\(\s*\.SymbolsPerBeat\(P\)\s*\)",
                              r"\1", top_text)
    if count != len(gate_units):
        sys.exit(f"gate-top: found {count} unit instances in chd_top.sv, expected {len(gate_units)}")
    top_copy = out / "chd_top.sv"
    top_copy.write_text(top_text)

    # Packages of the RTL in their order, the top's own reset synchronizer and
    # the units that stay RTL, then the netlists and the testbench
    rtl_files = flatten(ROOT / "rtl" / "chd_top.f")
    packages = [path for path in rtl_files if path.name.endswith("_pkg.sv")]
    packages.append(ROOT / "rtl" / "chd_reset_sync.sv")
    for unit in args.rtl_units:
        packages += [path for path in flatten(ROOT / "rtl" / f"chd_{unit}.f")
                     if path not in packages]
    if args.rtl_units:
        packages += [path for path in flatten(ROOT / "rtl" / "chd_common.f") if path not in packages]
    test_files = flatten(pathlib.Path(args.test).resolve() / "test.f")
    bench = [path for path in test_files if path not in rtl_files]

    # Leave out the checkers bound into a unit that is now a netlist, whose
    # parameters and inner signals are gone
    rtl_modules = {"chd_top"}
    for path in packages:
        rtl_modules.update(re.findall(r"^module\s+(\w+)", path.read_text(), re.M))
    kept_bench = []
    for path in bench:
        targets = set(re.findall(r"^bind\s+(\w+)", path.read_text(), re.M))
        if targets - rtl_modules:
            print(f"gate-top: {path.name} left out, it binds into {', '.join(sorted(targets - rtl_modules))}")
        else:
            kept_bench.append(path)
    bench = kept_bench
    # Tell the harness that the units are netlists
    lines = ["+define+CHD_GATE_NETLIST"]
    lines += [str(path) for path in packages + netlist_files + [top_copy] + bench]
    (out / "gate_top.f").write_text("\n".join(lines) + "\n")
    print(f"gate-top: {len(packages)} RTL files, {len(netlist_files)} netlists, "
          f"{len(bench)} testbench files in {out / 'gate_top.f'}")


if __name__ == "__main__":
    main()
