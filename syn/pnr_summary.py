#!/usr/bin/env python3
"""Print the routed figures of each unit and fail on anything missing or not met."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"no {path}")
    return path.read_text()


def metric(metrics, key, path):
    if key not in metrics:
        raise Missing(f"{key} missing from {path}")
    return metrics[key]


def unit_figures(build, unit):
    work = build / unit
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"
    figures = {}

    reason = work / "not_laid_out.txt"
    if reason.is_file():
        raise Missing(f"not laid out, {reason.read_text().strip()}")

    size = read_text(work / "size.txt").strip()
    if not size:
        raise Missing(f"{work / 'size.txt'} is empty")
    figures["size"] = size

    # Cells and area of the finished design, filler left out
    finish_json = logs / "6_report.json"
    finish = json.loads(read_text(finish_json))
    figures["cells"] = int(metric(finish, "finish__design__instance__count", finish_json))
    figures["macros"] = int(metric(finish, "finish__design__instance__count__macros", finish_json))
    figures["area"] = float(metric(finish, "finish__design__instance__area", finish_json))
    flow_setup = float(metric(finish, "finish__timing__setup__ws", finish_json))
    flow_hold = float(metric(finish, "finish__timing__hold__ws", finish_json))

    route_json = logs / "5_2_route.json"
    route = json.loads(read_text(route_json))
    figures["drc"] = int(metric(route, "detailedroute__route__drc_errors", route_json))

    # The router's own violation list agrees with its count
    drc_report = read_text(reports / "5_route_drc.rpt")
    listed = len(re.findall(r"^violation type:", drc_report, re.MULTILINE))
    if listed != figures["drc"]:
        raise Missing(f"5_route_drc.rpt lists {listed} violations, the metrics {figures['drc']}")

    # Slack per corner and routing state, from the final report's hook
    corner_report = reports / "6_corners.rpt"
    for line in read_text(corner_report).splitlines():
        match = re.fullmatch(r"(setup|hold) (WC|BC) (-?\d+\.\d)", line)
        if match:
            figures[(match[1], match[2])] = float(match[3])
            continue
        match = re.fullmatch(r"(nets|unrouted) (\d+)", line)
        if match:
            figures[match[1]] = int(match[2])
            continue
        raise Missing(f"cannot parse '{line}' in {corner_report}")
    for key in [(check, corner) for check in CHECKS for corner in CORNERS] + ["nets", "unrouted"]:
        if key not in figures:
            raise Missing(f"{key} missing from {corner_report}")
    if figures["nets"] == 0:
        raise Missing(f"no signal nets counted in {corner_report}")

    # The flow's own worst slack is the worst of the corners
    for check, flow_slack in (("setup", flow_setup), ("hold", flow_hold)):
        worst = min(figures[(check, corner)] for corner in CORNERS)
        if abs(worst - flow_slack) > 0.1:
            raise Missing(f"{check} slack {worst} in {corner_report} differs from {flow_slack} in {finish_json}")
    return figures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_summary.py BUILD_DIR UNIT...")
    build = Path(sys.argv[1])
    units = sys.argv[2:]
    failures = []

    header = f"{'unit':9} {'size':24} {'cells':>7} {'macros':>6} {'area um2':>9}"
    header += "".join(f" {check + ' ' + corner:>9}" for check in CHECKS for corner in CORNERS)
    header += f" {'DRC':>4} routed"
    print(header)
    for unit in units:
        try:
            figures = unit_figures(build, unit)
        except (Missing, ValueError, json.JSONDecodeError) as error:
            print(f"{unit:9} not measured: {error}")
            failures.append(f"{unit}: not measured")
            continue
        routed = figures["unrouted"] == 0
        line = f"{unit:9} {figures['size']:24} {figures['cells']:7d} {figures['macros']:6d} {figures['area']:9.1f}"
        line += "".join(f" {figures[(check, corner)]:9.1f}" for check in CHECKS for corner in CORNERS)
        line += f" {figures['drc']:4d} {'yes' if routed else 'no (%d nets)' % figures['unrouted']}"
        print(line)
        for check in CHECKS:
            for corner in CORNERS:
                if figures[(check, corner)] < 0:
                    failures.append(f"{unit}: {check} slack at {corner} is negative")
        if figures["drc"] > 0:
            failures.append(f"{unit}: {figures['drc']} router DRC violations")
        if not routed:
            failures.append(f"{unit}: {figures['unrouted']} nets unrouted")

    print("slack in ps, setup and hold after extraction of the routed layout")
    if failures:
        for failure in failures:
            print(f"pnr: {failure}")
        sys.exit(1)
    print(f"pnr: all {len(units)} units routed and met")


if __name__ == "__main__":
    main()
