#!/usr/bin/env python3
"""Layout figures of one unit from the reports of the OpenROAD flow"""
import json
import re
import sys
from pathlib import Path

STAGES = [
    ("synthesis", "1_2_yosys.v"),
    ("floorplan", "2_floorplan.odb"),
    ("placement", "3_place.odb"),
    ("clock tree", "4_cts.odb"),
    ("routing", "5_route.odb"),
    ("final", "6_final.odb"),
]


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def metrics(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return json.loads(path.read_text())


def metric(table, key, path):
    if key not in table:
        fail(f"no {key} in {path}")
    return table[key]


def main():
    build, design = Path(sys.argv[1]), sys.argv[2]
    results = build / "results/asap7" / design / "base"
    reports = build / "reports/asap7" / design / "base"
    logs = build / "logs/asap7" / design / "base"

    # Name the last stage whose result exists
    reached = "none"
    for stage, result in STAGES:
        if (results / result).is_file():
            reached = stage
    print(f"pnr report: {design} reached {reached}")

    # Read the slack of each check at its own corner
    corner_path = reports / "6_corner_slack.rpt"
    if not corner_path.is_file():
        fail(f"missing report {corner_path}")
    slack = dict(re.findall(r"corner (\w+)\s+worst slack \w+ (-?[\d.]+)", corner_path.read_text()))
    for corner in ("WC", "BC"):
        if corner not in slack:
            fail(f"no worst slack for corner {corner} in {corner_path}")

    # Read area, macros and power of the final design, and the router's DRC count
    finish_path = logs / "6_report.json"
    finish = metrics(finish_path)
    route_path = logs / "5_2_route.json"
    route = metrics(route_path)
    figures = [
        ("setup slack, WC (ps)", slack["WC"]),
        ("hold slack, BC (ps)", slack["BC"]),
        ("standard cells", metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        ("cell area (um2)", metric(finish, "finish__design__instance__area__stdcell", finish_path)),
        ("utilization", metric(finish, "finish__design__instance__utilization", finish_path)),
        ("macros", metric(finish, "finish__design__instance__count__macros", finish_path)),
        ("routing DRC violations", metric(route, "detailedroute__route__drc_errors", route_path)),
        ("total power (W)", metric(finish, "finish__power__total", finish_path)),
    ]
    for name, value in figures:
        print(f"  {name:<24} {value}")


if __name__ == "__main__":
    main()
