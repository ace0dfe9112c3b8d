#!/usr/bin/env python3
"""Layout results per unit."""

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
    slack = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if fields[:1] == ["unrouted_nets"] and len(fields) == 2:
            unrouted = int(fields[1])
        elif fields[:1] == ["slack"] and len(fields) == 4 and fields[3] == "none":
            raise MissingReport(f"no {fields[1]} {fields[2]} path in {path}")
        elif fields[:1] == ["slack"] and len(fields) == 4:
            slack[fields[1], fields[2]] = float(fields[3])
        else:
            raise MissingReport(f"unparsed line in {path}: {line}")
    if unrouted is None:
        raise MissingReport(f"no unrouted net count in {path}")
    for corner in CORNERS:
        for check in CHECKS:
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


def unit_row(build, unit):
    too_large = build / unit / "too_large.txt"
    if too_large.is_file():
        cells, limit = read_text(too_large).split()
        return [unit, f"not laid out: {cells} cells, over the limit of {limit} for one run", "FAIL"]
    flow = build / unit / "flow"
    logs = flow / "logs" / "asap7" / unit / "base"
    reports = flow / "reports" / "asap7" / unit / "base"
    cells_in = read_metric(logs / "2_1_floorplan.json", "floorplan__design__instance__count__stdcell")
    final = logs / "6_report.json"
    cells_out = read_metric(final, "finish__design__instance__count__stdcell") \
        - read_metric(final, "finish__design__instance__count__class:tap_cell")
    macros = read_metric(final, "finish__design__instance__count__macros")
    unrouted, slack = read_checks(reports / "6_final_checks.rpt")
    drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    equivalence = read_text(build / unit / "eq" / "result.txt").strip()
    minutes = int(read_text(flow / "seconds.txt")) / 60
    gate = "none"
    if Path(f"dv/gate/tb_{unit}_reset.sv").is_file():
        gate = read_text(build / unit / "gate" / "result.txt").strip()
    passed = (unrouted == 0 and drc == 0 and min(slack.values()) >= 0
              and equivalence == "equivalent" and gate in ("pass", "none"))
    return [unit, str(cells_in), str(cells_out), str(macros), "yes" if unrouted == 0 else f"no ({unrouted} open)",
            str(drc)] + [f"{slack[corner, check]:.1f}" for corner in CORNERS for check in CHECKS] \
        + [equivalence, gate, f"{minutes:.0f}", "pass" if passed else "FAIL"]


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
            row = unit_row(args.build, unit)
        except (MissingReport, ValueError, json.JSONDecodeError) as error:
            row = [unit, f"check cannot run: {error}", "FAIL"]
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
