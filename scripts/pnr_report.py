#!/usr/bin/env python3
"""Read the layout flow's reports and fail on any routing, DRC or timing miss."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"pnr: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py FLOW_WORK_DIR DESIGN")
    design = sys.argv[2]
    reports = Path(sys.argv[1]) / "reports/asap7" / design / "base"
    misses = []

    # Per-corner slack and unrouted nets, from the signoff hook
    slack = {}
    counts = {}
    for line in read(reports / "6_klv_signoff.rpt").splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "slack":
            slack[(fields[1], fields[2])] = float(fields[3])
        elif len(fields) == 2 and fields[0] in ("nets_checked", "nets_unrouted"):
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
    if drc > 0:
        misses.append(f"{drc} router DRC violations")

    # The flow's own figure, worst over both corners, must agree
    finish = read(reports / "6_finish.rpt")
    flow_slack = {}
    for check, min_max in (("setup", "max"), ("hold", "min")):
        match = re.search(rf"^worst slack {min_max} (\S+)", finish, re.MULTILINE)
        if not match:
            fail(f"no 'worst slack {min_max}' in 6_finish.rpt")
        flow_slack[check] = float(match.group(1))
        worst = min(slack[(corner, check)] for corner in CORNERS)
        if abs(flow_slack[check] - worst) > 1.0:
            fail(f"{check} slack {flow_slack[check]} in 6_finish.rpt against {worst} per corner")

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
