#!/usr/bin/env python3
"""Layout report per block"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK_LINE = re.compile(r"slack (\w+) (setup|hold) worst (\S+) total (\S+)$")


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def read_slack(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    for line in path.read_text().splitlines():
        match = SLACK_LINE.match(line.strip())
        if not match:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        corner, check, worst, total = match.groups()
        slack[corner, check] = (float(worst), float(total))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {corner} {check} slack in {path}")
    return slack


def read_power(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "Total":
            try:
                return float(fields[4])
            except (IndexError, ValueError):
                raise ReportError(f"unparsed power line in {path}: {line!r}")
    raise ReportError(f"no Total power in {path}")


def read_block(work, nickname):
    logs = work / "logs" / "asap7" / nickname / "base"
    reports = work / "reports" / "asap7" / nickname / "base"
    final = read_metrics(logs / "6_report.json")
    route = read_metrics(logs / "5_2_route.json")
    if not (reports / "5_route_drc.rpt").is_file() and not (reports / "6_finish.rpt").is_file():
        raise ReportError(f"missing the route and finish reports in {reports}")
    figures = {
        "cells": int(metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json")),
        "macros": int(metric(final, "finish__design__instance__count__macros", logs / "6_report.json")),
        "area": float(metric(final, "finish__design__instance__area", logs / "6_report.json")),
        "util": float(metric(final, "finish__design__instance__utilization", logs / "6_report.json")),
        "drc": int(metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")),
        "slack": read_slack(reports / "apv_corners.rpt"),
        "power": {corner: read_power(reports / f"apv_power_{corner}.rpt") for corner in CORNERS},
    }
    return figures


def misses(figures):
    found = []
    for (corner, check), (worst, _total) in sorted(figures["slack"].items()):
        if worst < 0:
            found.append(f"{corner} {check} slack {worst:.1f} ps")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="WORK_HOME of the flow")
    parser.add_argument("blocks", nargs="+", help="flow nicknames of the blocks")
    args = parser.parse_args()

    header = (f"{'block':32} {'cells':>7} {'macros':>6} {'area um2':>9} {'util':>5} "
              + " ".join(f"{c + ' ' + k + ' wns/tns ps':>22}" for c in CORNERS for k in CHECKS)
              + f" {'DRC':>4} " + " ".join(f"{'power ' + c + ' mW':>11}" for c in CORNERS))
    print("pnr-report: " + header)
    errors = 0
    missed = 0
    for nickname in args.blocks:
        name = nickname.removeprefix("apv_top_") if nickname != "apv_top" else nickname
        try:
            figures = read_block(args.work, nickname)
        except ReportError as error:
            print(f"pnr-report: {name:32} FAILED, {error}")
            errors += 1
            continue
        slack = " ".join(f"{figures['slack'][c, k][0]:>10.1f}/{figures['slack'][c, k][1]:<11.1f}"
                         for c in CORNERS for k in CHECKS)
        power = " ".join(f"{figures['power'][c] * 1e3:>11.3f}" for c in CORNERS)
        print(f"pnr-report: {name:32} {figures['cells']:>7} {figures['macros']:>6} {figures['area']:>9.0f} "
              f"{figures['util']:>5.2f} {slack} {figures['drc']:>4} {power}")
        for miss in misses(figures):
            print(f"pnr-report: {name:32} missed, {miss}")
            missed += 1
    if errors:
        print(f"pnr-report: FAILED, {errors} of {len(args.blocks)} blocks without a complete report")
        return 1
    if missed:
        print(f"pnr-report: FAILED, {missed} checks missed")
        return 1
    count = len(args.blocks)
    print(f"pnr-report: {count} block{'s' if count != 1 else ''} routed with no negative slack and no DRC violation")
    return 0


if __name__ == "__main__":
    sys.exit(main())
