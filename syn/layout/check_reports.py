#!/usr/bin/env python3
"""Pass or fail a routed unit from the layout flow's reports and logs."""
import argparse
import json
import re
import sys
from pathlib import Path

SLACK_ROW = re.compile(r"^(\S+)\s+(-?[\d.]+)$")
CHECKS = ("setup", "hold", "recovery", "removal")


def read_json(path, errors):
    if not path.is_file():
        errors.append(f"missing {path.name}")
        return {}
    return json.loads(path.read_text())


def metric(data, key, name, errors):
    if key not in data:
        errors.append(f"{name} has no {key}")
        return None
    return data[key]


def final_checks(path, corners, errors):
    """Net counts and the worst slack of each corner and kind, refusing any line it cannot place."""
    slacks = {}
    nets = {}
    if not path.is_file():
        errors.append(f"missing {path.name}")
        return slacks, nets
    section = None
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text or set(text) <= {"-"} or text.split() == ["Group", "Slack"]:
            continue
        match = re.match(r"^(signal|unrouted) nets (\d+)$", text)
        if match:
            nets[match.group(1)] = int(match.group(2))
            continue
        if text.startswith("unrouted "):
            continue
        match = re.match(rf"^corner (\S+) ({'|'.join(CHECKS)})$", text)
        if match:
            section = (match.group(1), match.group(2))
            slacks[section] = None
            continue
        match = SLACK_ROW.match(text)
        if match and section is not None:
            value = float(match.group(2))
            slacks[section] = value if slacks[section] is None else min(slacks[section], value)
            continue
        errors.append(f"unparsed line in {path.name}: {line}")
    for corner in corners:
        for kind in CHECKS:
            if slacks.get((corner, kind)) is None:
                errors.append(f"no {kind} slack for corner {corner} in {path.name}")
    return slacks, nets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()
    errors = []
    failures = []

    route = read_json(args.logs / "5_2_route.json", errors)
    drc = metric(route, "detailedroute__route__drc_errors", "5_2_route.json", errors)
    if drc is not None and drc != 0:
        failures.append(f"{drc} router DRC violations")
    drc_report = args.reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        errors.append("missing 5_route_drc.rpt")
    elif drc_report.read_text().strip():
        failures.append("5_route_drc.rpt lists violations")

    corners = args.corners.split()
    slacks, nets = final_checks(args.reports / "7_final_checks.rpt", corners, errors)
    if nets.get("signal") is None or nets.get("unrouted") is None:
        errors.append("no count of routed nets in 7_final_checks.rpt")
    elif nets["signal"] == 0:
        errors.append("7_final_checks.rpt counts no signal net")
    elif nets["unrouted"] != 0:
        failures.append(f"{nets['unrouted']} of {nets['signal']} signal nets unrouted")

    for (corner, kind), value in sorted(slacks.items()):
        if value is not None and value < 0:
            failures.append(f"negative {kind} slack at {corner}")

    for line in errors:
        print(f"report error: {line}")
    for line in failures:
        print(f"fail: {line}")
    for (corner, kind), value in sorted(slacks.items()):
        if value is not None:
            print(f"{kind} slack at {corner}: {value:.2f} ps")
    if drc is not None:
        print(f"router DRC violations: {drc}")
    if nets.get("signal") is not None:
        print(f"signal nets: {nets['signal']}, unrouted: {nets.get('unrouted')}")
    if errors or failures:
        sys.exit(1)
    print("layout checks passed")


if __name__ == "__main__":
    main()
