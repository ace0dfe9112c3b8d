#!/usr/bin/env python3
"""Layout results per unit and per block."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")


class MissingReport(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise MissingReport(f"missing {path}")
    return path.read_text()


def read_metric(path, key):
    metrics = json.loads(read_text(path))
    if key not in metrics:
        raise MissingReport(f"no {key} in {path}")
    return metrics[key]


def read_checks(path):
    unrouted = None
    clear_pins = None
    slack = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if fields[:1] == ["unrouted_nets"] and len(fields) == 2:
            unrouted = int(fields[1])
        elif fields[:1] == ["clear_pins"] and len(fields) == 2:
            clear_pins = int(fields[1])
        elif fields[:1] == ["slack"] and len(fields) == 4 and fields[3] == "none":
            # Only a part without clear pins may lack recovery and removal paths
            if clear_pins != 0 or fields[2] not in ("recovery", "removal"):
                raise MissingReport(f"no {fields[1]} {fields[2]} path in {path}")
        elif fields[:1] == ["slack"] and len(fields) == 4:
            slack[fields[1], fields[2]] = float(fields[3])
        else:
            raise MissingReport(f"unparsed line in {path}: {line}")
    if unrouted is None:
        raise MissingReport(f"no unrouted net count in {path}")
    if clear_pins is None:
        raise MissingReport(f"no clear pin count in {path}")
    for corner in CORNERS:
        for check in CHECKS:
            if clear_pins == 0 and check in ("recovery", "removal"):
                continue
            if (corner, check) not in slack:
                raise MissingReport(f"no {corner} {check} slack in {path}")
    return unrouted, slack


def count_drc(report, metrics):
    # Count the router's violation blocks and require the route metric to agree
    listed = len(re.findall(r"^\s*violation type:", read_text(report), re.MULTILINE))
    counted = read_metric(metrics, "detailedroute__route__drc_errors")
    if listed != counted:
        raise MissingReport(f"{report} lists {listed} violations, the route metric {counted}")
    return listed


def part_row(name, unit_dir, part_dir, part, gate_unit):
    too_large = part_dir / "too_large.txt"
    if too_large.is_file():
        cells, limit = read_text(too_large).split()
        return [name, f"not laid out: {cells} cells, over the limit of {limit} for one run", "FAIL"]
    flow = part_dir / "flow"
    logs = flow / "logs" / "asap7" / part / "base"
    reports = flow / "reports" / "asap7" / part / "base"
    cells_in = read_metric(logs / "2_1_floorplan.json", "floorplan__design__instance__count__stdcell")
    final = logs / "6_report.json"
    cells_out = read_metric(final, "finish__design__instance__count__stdcell") \
        - read_metric(final, "finish__design__instance__count__class:tap_cell")
    macros = read_metric(final, "finish__design__instance__count__macros")
    unrouted, slack = read_checks(reports / "6_final_checks.rpt")
    drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    equivalence = read_text(part_dir / "eq" / "result.txt").strip()
    minutes = int(read_text(flow / "seconds.txt")) / 60
    gate = "none"
    if Path(f"dv/gate/tb_{gate_unit}_reset.sv").is_file():
        gate = read_text(unit_dir / "gate" / "result.txt").strip()
    passed = (unrouted == 0 and drc == 0 and min(slack.values()) >= 0
              and equivalence == "equivalent" and gate in ("pass", "none"))
    return [name, str(cells_in), str(cells_out), str(macros), "yes" if unrouted == 0 else f"no ({unrouted} open)",
            str(drc)] + [f"{slack[corner, check]:.1f}" if (corner, check) in slack else "no clear pin"
                         for corner in CORNERS for check in CHECKS] \
        + [equivalence, gate, f"{minutes:.0f}", "pass" if passed else "FAIL"]


def unit_rows(build, unit):
    # A unit laid out in parts lists its blocks after the unit itself
    unit_dir = build / unit
    parts = unit_dir / "parts.txt"
    if not parts.is_file():
        return [part_row(unit, unit_dir, unit_dir, unit, unit)]
    rows = []
    for line in read_text(parts).splitlines():
        fields = line.split()
        if len(fields) != 4:
            raise MissingReport(f"unparsed line in {parts}: {line}")
        part, _, _, folder = fields
        if folder == ".":
            name, part_dir = unit, unit_dir
        else:
            name, part_dir = f"{unit}/{part}", Path(folder)
        try:
            rows.append(part_row(name, unit_dir, part_dir, part, unit))
        except (MissingReport, ValueError, json.JSONDecodeError) as error:
            rows.append([name, f"check cannot run: {error}", "FAIL"])
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=Path("build/layout"))
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "cells_in", "cells_out", "macros", "routed", "drc"] \
        + [f"{corner}_{check}_ps" for corner in CORNERS for check in CHECKS] \
        + ["equivalence", "gate_reset", "flow_min", "result"]
    rows = [header]
    failed = False
    for unit in args.units:
        try:
            unit_result = unit_rows(args.build, unit)
        except (MissingReport, ValueError, json.JSONDecodeError) as error:
            unit_result = [[unit, f"check cannot run: {error}", "FAIL"]]
        for row in unit_result:
            failed |= row[-1] != "pass"
            rows.append(row)

    widths = [max(len(row[index]) for row in rows if len(row) > 3)
              for index in range(len(header))]
    for row in rows:
        if len(row) == 3:
            print(f"{row[0]:<{widths[0]}}  {row[1]}")
        else:
            print("  ".join(field.ljust(width) for field, width in zip(row, widths)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
