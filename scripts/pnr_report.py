#!/usr/bin/env python3
"""Read the layout flow's reports and fail on any routing, DRC or timing miss."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
FLOW_CHECKS = ("setup", "hold")


def fail(message):
    print(f"pnr: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        fail(f"no {key} in {path.name}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        fail(f"{key} in {path.name} is not a number: {value!r}")
    return value


def read_metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        fail(f"cannot parse {path}: {error}")


def agree(name, flow_value, own_value, tolerance):
    if abs(flow_value - own_value) > tolerance:
        fail(f"{name}: {flow_value} in the flow's report against {own_value} here")


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py FLOW_WORK_DIR DESIGN")
    work = Path(sys.argv[1])
    design = sys.argv[2]
    reports = work / "reports/asap7" / design / "base"
    logs = work / "logs/asap7" / design / "base"
    misses = []

    # Per-corner slack and unrouted nets, from the signoff hook. Setup and hold
    # cover every check, recovery and removal those of the reset pins alone.
    slack = {}
    counts = {}
    for line in read(reports / "6_klv_signoff.rpt").splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "slack" and fields[1] in CORNERS and fields[2] in CHECKS:
            if fields[3] == "none":
                fail(f"no {fields[2]} check timed at {fields[1]}: {line!r}")
            try:
                value = float(fields[3])
            except ValueError:
                fail(f"unparsed slack in 6_klv_signoff.rpt: {line!r}")
            # OpenSTA gives a huge slack when a corner has no timed path
            if not abs(value) < 1e6:
                fail(f"no {fields[2]} path timed at {fields[1]}: {line!r}")
            slack[(fields[1], fields[2])] = value
        elif len(fields) == 2 and fields[0] in ("nets_checked", "nets_unrouted") and fields[1].isdigit():
            counts[fields[0]] = int(fields[1])
        elif len(fields) == 2 and fields[0] == "unrouted":
            continue
        else:
            fail(f"unparsed line in 6_klv_signoff.rpt: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                fail(f"no {check} slack for corner {corner}")
            if slack[(corner, check)] < 0:
                misses.append(f"{check} slack {slack[(corner, check)]:.1f} ps at {corner}")
    for key in ("nets_checked", "nets_unrouted"):
        if key not in counts:
            fail(f"no {key} line in 6_klv_signoff.rpt")
    if counts["nets_checked"] == 0:
        fail("no signal nets checked")
    if counts["nets_unrouted"] > 0:
        misses.append(f"{counts['nets_unrouted']} unrouted nets")

    # Detailed router violations, one entry per violation
    drc_text = read(reports / "5_route_drc.rpt")
    drc = len(re.findall(r"^\s*violation type:", drc_text, re.MULTILINE))
    if drc == 0 and drc_text.strip():
        fail("5_route_drc.rpt is not empty but lists no violation")
    route_json = logs / "5_2_route.json"
    agree("router DRC violations",
          metric(read_metrics(route_json), route_json, "detailedroute__route__drc_errors"), drc, 0)
    if drc > 0:
        misses.append(f"{drc} router DRC violations")

    # The flow's own worst slack, over both corners, must agree
    worst = {check: min(slack[(corner, check)] for corner in CORNERS) for check in FLOW_CHECKS}
    match = re.search(r"^worst slack max (\S+)", read(reports / "6_finish.rpt"), re.MULTILINE)
    if not match:
        fail("no 'worst slack max' in 6_finish.rpt")
    try:
        agree("worst setup slack in 6_finish.rpt", float(match.group(1)), worst["setup"], 1.0)
    except ValueError:
        fail(f"unparsed worst slack in 6_finish.rpt: {match.group(0)!r}")
    report_json = logs / "6_report.json"
    final = read_metrics(report_json)
    for check in FLOW_CHECKS:
        key = f"finish__timing__{check}__ws"
        agree(f"{key} in 6_report.json", metric(final, report_json, key), worst[check], 1.0)

    print(f"Layout of {design} (KLV_SMALL, KLV_LAYOUT), ASAP7, 2222 ps")
    print(f"{'check':<24}{'WC':>10}{'BC':>10}")
    for check in CHECKS:
        print(f"{'worst ' + check + ' slack ps':<24}"
              + "".join(f"{slack[(corner, check)]:>10.1f}" for corner in CORNERS))
    print(f"{'signal nets routed':<24}{counts['nets_checked'] - counts['nets_unrouted']:>10}"
          f" of {counts['nets_checked']}")
    print(f"{'router DRC violations':<24}{drc:>10}")
    if misses:
        for miss in misses:
            print(f"pnr: MISS {miss}")
        sys.exit(1)
    print("pnr: PASS")


main()
