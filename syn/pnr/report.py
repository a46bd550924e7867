#!/usr/bin/env python3
"""Sum up one routed layout from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path


class Missing(Exception):
    pass


def section(text, title):
    """Lines of one titled section of a stage report."""
    match = re.search(r"^finish %s\n-+\n(.*?)(?=^=====|\Z)" % re.escape(title), text, re.M | re.S)
    if not match:
        raise Missing(f"no section '{title}'")
    return match.group(1)


def number(text, pattern, what):
    match = re.search(pattern, text, re.M)
    if not match:
        raise Missing(f"no {what}")
    return float(match.group(1))


def worst_path(text, delay):
    """Corner and slack of the worst path, since the report gives one path per group."""
    body = section(text, f"report_checks -path_delay {delay}")
    paths = []
    for path in re.split(r"^Startpoint: ", body, flags=re.M)[1:]:
        corner = re.search(r"^Corner: (\S+)$", path, re.M)
        slack = re.search(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$", path, re.M)
        if not corner or not slack:
            raise Missing(f"no corner or slack in a {delay} path")
        paths.append((float(slack.group(1)), corner.group(1)))
    if not paths:
        raise Missing(f"no {delay} path")
    slack, corner = min(paths)
    return corner, slack


def corner_slacks(path):
    """Worst setup and hold slack of each corner, with the failing endpoint count."""
    if not path.exists():
        raise Missing(f"no {path}")
    found = {}
    for line in path.read_text().splitlines():
        match = re.match(r"^corner (\S+) (setup|hold) (-?[\d.]+) failing (\d+)$", line)
        if not match:
            raise Missing(f"unparsed line in {path.name}: {line}")
        found[(match.group(1), match.group(2))] = (float(match.group(3)), int(match.group(4)))
    return found


def summarize(work, top):
    reports = work / "reports/asap7" / top / "base"
    logs = work / "logs/asap7" / top / "base"
    final = reports / "6_finish.rpt"
    metrics = logs / "6_report.json"
    route_log = logs / "5_2_route.log"
    for path in (final, metrics, route_log):
        if not path.exists():
            raise Missing(f"no {path}")
    text = final.read_text()
    figures = json.loads(metrics.read_text())
    route = route_log.read_text()

    corners = list(dict.fromkeys(re.findall(r"^read_liberty -corner (\S+) ", route, re.M)))
    if not corners:
        raise Missing("no corners named in the route log")
    by_corner = corner_slacks(reports / "6_corners.rpt")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in by_corner:
                raise Missing(f"no {check} slack at corner {corner}")
    corner_names = corners
    corners = " and ".join(corners)
    setup_corner, setup = worst_path(text, "max")
    hold_corner, hold = worst_path(text, "min")
    tns = number(section(text, "report_tns"), r"^tns max (-?[\d.]+)$", "total negative slack")
    setup_count = number(section(text, "setup_violation_count"), r"^setup violation count (\d+)$",
                         "setup violation count")
    hold_count = number(section(text, "hold_violation_count"), r"^hold violation count (\d+)$",
                        "hold violation count")

    keys = {
        "utilization": "finish__design__instance__utilization",
        "cells": "finish__design__instance__count__stdcell",
        "macros": "finish__design__instance__count__macros",
        "area": "finish__design__instance__area",
    }
    for key in keys.values():
        if key not in figures:
            raise Missing(f"no {key} in {metrics.name}")
    if re.search(r"unrouted nets", route, re.I):
        raise Missing("the router left unrouted nets")
    if not re.search(r"^\[INFO DRT-0198\] Complete detail routing\.", route, re.M):
        raise Missing("the router did not report a complete detailed route")

    # The last count of the router's own checks, and its report of what is left
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", route, re.M)
    if not counts:
        raise Missing("no violation count from the router")
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.exists():
        raise Missing(f"no {drc_report}")
    listed = len(re.findall(r"^\s*violation type:", drc_report.read_text(), re.M))
    drc = max(int(counts[-1]), listed)

    lines = [
        f"design                 {top}",
        f"worst setup slack      {setup:.1f} ps at {setup_corner} (worst of {corners})",
        f"worst hold slack       {hold:.1f} ps at {hold_corner} (worst of {corners})",
        f"total negative slack   {tns:.1f} ps",
        f"setup violations       {setup_count:.0f}",
        f"hold violations        {hold_count:.0f}",
    ]
    for corner in corner_names:
        for check in ("setup", "hold"):
            slack, failing = by_corner[(corner, check)]
            lines.append(f"{check} slack at {corner:<9s} {slack:.1f} ps, {failing} failing endpoints")
    lines += [
        f"utilization            {100 * figures[keys['utilization']]:.1f}%",
        f"cell and macro area    {figures[keys['area']]:.0f} um^2",
        f"standard cells         {figures[keys['cells']]} (taps included)",
        f"macros                 {figures[keys['macros']]}",
        f"router DRC violations  {drc}",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the run")
    parser.add_argument("top")
    parser.add_argument("--summary", type=Path)
    args = parser.parse_args()
    try:
        summary = summarize(args.work, args.top)
    except Missing as error:
        sys.exit(f"{args.top}: {error}")
    print(summary, end="")
    if args.summary:
        args.summary.write_text(summary)


if __name__ == "__main__":
    main()
