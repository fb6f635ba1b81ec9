#!/usr/bin/env python3
"""Pass check of one layout from the flow's own reports and metrics."""

import argparse
import json
import re
import sys
from pathlib import Path

SIGNOFF_CORNER = re.compile(
    r"corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")
SIGNOFF_NETS = re.compile(r"nets signal (\d+) unrouted (\d+)$")
SIGNOFF_CELLS = re.compile(r"cells (\d+) macros (\d+)$")


class CheckError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise CheckError(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise CheckError(f"{path} has no {key}")
    return metrics[key]


def read_signoff(path, corners):
    if not path.is_file():
        raise CheckError(f"missing {path}")
    slack = {}
    nets = None
    cells = None
    for line in path.read_text().splitlines():
        if match := SIGNOFF_CORNER.match(line):
            slack[match[1]] = [float(value) for value in match.groups()[1:]]
        elif match := SIGNOFF_NETS.match(line):
            nets = (int(match[1]), int(match[2]))
        elif match := SIGNOFF_CELLS.match(line):
            cells = (int(match[1]), int(match[2]))
        else:
            raise CheckError(f"{path}: unparsed line '{line}'")
    for corner in corners:
        if corner not in slack:
            raise CheckError(f"{path} has no corner {corner}")
    if nets is None or cells is None:
        raise CheckError(f"{path} lacks the net or cell count")
    return slack, nets, cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", required=True, help="WORK_HOME of the flow")
    parser.add_argument("--design", required=True)
    parser.add_argument("--platform", default="ihp-sg13g2")
    parser.add_argument("--corners", default="slow fast")
    parser.add_argument("--summary", help="file for the summary lines")
    args = parser.parse_args()

    flow = Path(args.flow)
    part = Path(args.platform) / args.design / "base"
    logs = flow / "logs" / part
    reports = flow / "reports" / part
    corners = args.corners.split()
    lines = []
    failures = []

    try:
        route_json = logs / "5_2_route.json"
        route = read_metrics(route_json)
        drc = int(metric(route, "detailedroute__route__drc_errors", route_json))
        drc_report = reports / "5_route_drc.rpt"
        if not drc_report.is_file():
            raise CheckError(f"missing {drc_report}")

        final_json = logs / "6_report.json"
        final = read_metrics(final_json)
        area = float(metric(final, "finish__design__instance__area__stdcell", final_json))
        macro_area = float(metric(final, "finish__design__instance__area__macros", final_json))
        utilization = float(metric(final, "finish__design__instance__utilization", final_json))
        core_area = float(metric(final, "finish__design__core__area", final_json))

        slack, (signal_nets, unrouted), (cells, macros) = read_signoff(
            reports / "6_signoff.rpt", corners)
    except (CheckError, ValueError, json.JSONDecodeError) as error:
        print(f"FAIL  layout check {args.design}: {error}")
        return 1

    lines.append(f"design       {args.design}")
    lines.append(f"cells        {cells} (macros {macros})")
    lines.append(f"area         {area:.0f} um2 standard cells, {macro_area:.0f} um2 macros, "
                 f"core {core_area:.0f} um2")
    lines.append(f"utilization  {100 * utilization:.1f} %")
    lines.append(f"routed nets  {signal_nets - unrouted} of {signal_nets}")
    lines.append(f"router DRC   {drc}")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    for corner in corners:
        setup_ws, setup_tns, hold_ws, hold_tns = slack[corner]
        lines.append(f"{corner:<5} setup ws {setup_ws:+.3f} ns tns {setup_tns:.3f} ns, "
                     f"hold ws {hold_ws:+.3f} ns tns {hold_tns:.3f} ns")
        if setup_ws < 0:
            failures.append(f"setup at {corner} {setup_ws:+.3f} ns")
        if hold_ws < 0:
            failures.append(f"hold at {corner} {hold_ws:+.3f} ns")

    verdict = "PASS" if not failures else "FAIL"
    lines.append(f"{verdict}  layout check {args.design}" +
                 (f": {', '.join(failures)}" if failures else ""))
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.summary:
        Path(args.summary).write_text(text)
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
