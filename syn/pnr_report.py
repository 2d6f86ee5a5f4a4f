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


def insertion_limits():
    path = Path(__file__).resolve().parent / "constraints.sdc"
    text = path.read_text()
    limits = []
    for name in ("insertion_min", "insertion_max"):
        found = re.search(rf"^set {name} (\d+)$", text, re.M)
        if not found:
            fail(f"no {name} in {path}")
        limits.append(float(found.group(1)))
    return limits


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

    # Read the worst slack of each check at each corner
    corner_path = reports / "6_corner_slack.rpt"
    if not corner_path.is_file():
        fail(f"missing report {corner_path}")
    slack = {
        (corner, check): value
        for corner, check, value in re.findall(r"^corner (\w+) (setup|hold) (\S+)$", corner_path.read_text(), re.M)
    }
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if not re.fullmatch(r"-?[\d.]+", slack.get((corner, check), "")):
                fail(f"no worst {check} slack for corner {corner} in {corner_path}")

    # Read the earliest and latest arrival of the rising clock edge at the flops of each corner
    clock_path = reports / "6_clock_latency.rpt"
    if not clock_path.is_file():
        fail(f"missing report {clock_path}")
    latency = {}
    for corner, body in re.findall(r"^corner (\w+)\n(.*?)(?=^corner |\Z)", clock_path.read_text(), re.M | re.S):
        rise = re.search(r"^rise -> rise$.*?^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$", body, re.M | re.S)
        if rise:
            latency[corner] = (float(rise.group(1)), float(rise.group(2)))
    for corner in ("WC", "BC"):
        if corner not in latency:
            fail(f"no clock latency for corner {corner} in {clock_path}")

    # Read area, macros and power of the final design, and the router's DRC count
    finish_path = logs / "6_report.json"
    finish = metrics(finish_path)
    route_path = logs / "5_2_route.json"
    route = metrics(route_path)
    figures = [
        ("setup slack, WC (ps)", slack["WC", "setup"]),
        ("hold slack, BC (ps)", slack["BC", "hold"]),
        ("setup slack, BC (ps)", slack["BC", "setup"]),
        ("hold slack, WC (ps)", slack["WC", "hold"]),
        ("clock latency, BC (ps)", "{:.1f} to {:.1f}".format(*latency["BC"])),
        ("clock latency, WC (ps)", "{:.1f} to {:.1f}".format(*latency["WC"])),
        ("standard cells", metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        ("cell area (um2)", metric(finish, "finish__design__instance__area__stdcell", finish_path)),
        ("utilization", metric(finish, "finish__design__instance__utilization", finish_path)),
        ("macros", metric(finish, "finish__design__instance__count__macros", finish_path)),
        ("routing DRC violations", metric(route, "detailedroute__route__drc_errors", route_path)),
        ("total power (W)", metric(finish, "finish__power__total", finish_path)),
    ]
    for name, value in figures:
        print(f"  {name:<24} {value}")

    # Pass only with every slack met at both corners, the flop clocks within the insertion
    # delays that the constraints assume of a neighbor, and a clean route
    faults = [f"{check} slack at {corner} is {value} ps" for (corner, check), value in slack.items() if value.startswith("-")]
    insertion_min, insertion_max = insertion_limits()
    if latency["BC"][0] < insertion_min:
        faults.append(f"the earliest flop clock at BC ({latency['BC'][0]} ps) is below insertion_min ({insertion_min} ps)")
    if latency["WC"][1] > insertion_max:
        faults.append(f"the latest flop clock at WC ({latency['WC'][1]} ps) is above insertion_max ({insertion_max} ps)")
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    if drc != 0:
        faults.append(f"{drc} routing DRC violations")
    if reached != "final":
        faults.append(f"the flow stopped after {reached}")
    if faults:
        fail("FAIL, " + ", ".join(faults))
    print(f"pnr report: {design} PASS")


if __name__ == "__main__":
    main()
