#!/usr/bin/env python3
"""Sum up one routed layout from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path


ALLOWANCES = Path(__file__).resolve().parent.parent / "allowances.txt"
CHECKS = ("setup", "hold", "recovery", "removal")


class Missing(Exception):
    pass


def read_allowances(path, step, build, unit):
    """Known misses of one run: check -> (least slack, most failing ends, reason)."""
    allowed = {}
    if not path.exists():
        return allowed
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split(None, 6)
        if len(fields) < 7 or fields[3] not in CHECKS:
            sys.exit(f"{path}:{number}: expected step, build, unit, check, slack, ends and reason")
        if fields[:3] == [step, build, unit]:
            allowed[fields[3]] = (float(fields[4]), int(fields[5]), fields[6])
    return allowed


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
    """Worst slack of each check at each corner, with the failing endpoint count."""
    if not path.exists():
        raise Missing(f"no {path}")
    found = {}
    enabled = None
    for line in path.read_text().splitlines():
        switch = re.match(r"^recovery and removal checks (\d+)$", line)
        if switch:
            enabled = int(switch.group(1))
            continue
        empty = re.match(r"^corner (\S+) (\S+) none$", line)
        if empty:
            raise Missing(f"no {empty.group(2)} path at corner {empty.group(1)}")
        match = re.match(r"^corner (\S+) (%s) (-?[\d.]+) failing (\d+)$" % "|".join(CHECKS), line)
        if not match:
            raise Missing(f"unparsed line in {path.name}: {line}")
        found[(match.group(1), match.group(2))] = (float(match.group(3)), int(match.group(4)))
    if enabled != 1:
        raise Missing(f"recovery and removal checks were not on in {path.name}")
    return found


def summarize(work, top, allowed):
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
        for check in CHECKS:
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
        f"worst setup slack      {setup:.1f} ps at {setup_corner} (worst of {corners}, recovery included)",
        f"worst hold slack       {hold:.1f} ps at {hold_corner} (worst of {corners}, removal included)",
        f"total negative slack   {tns:.1f} ps",
        f"setup violations       {setup_count:.0f}",
        f"hold violations        {hold_count:.0f}",
    ]
    for corner in corner_names:
        for check in CHECKS:
            slack, failing = by_corner[(corner, check)]
            lines.append(f"{check + ' slack at ' + corner:<22s} {slack:.1f} ps, {failing} failing endpoints")
    lines += [
        f"utilization            {100 * figures[keys['utilization']]:.1f}%",
        f"cell and macro area    {figures[keys['area']]:.0f} um^2",
        f"standard cells         {figures[keys['cells']]} (taps included)",
        f"macros                 {figures[keys['macros']]}",
        f"router DRC violations  {drc}",
    ]

    # Sign-off: no negative slack and no failing end at any corner, unless
    # a known miss allows it, and no router violation
    misses = []
    for corner in corner_names:
        for check in CHECKS:
            slack, failing = by_corner[(corner, check)]
            if slack >= 0 and failing == 0:
                continue
            least, most, reason = allowed.get(check, (0.0, 0, None))
            if slack < least or failing > most:
                misses.append(f"{check} at {corner}: {slack:.1f} ps, {failing} failing endpoints")
            else:
                lines.append(f"allowed {check} at {corner}: {slack:.1f} ps, {failing} failing endpoints"
                             f" (at most {least:.1f} ps and {most}: {reason})")
    for check, count in (("setup", setup_count), ("hold", hold_count)):
        kin = ("setup", "recovery") if check == "setup" else ("hold", "removal")
        most = sum(allowed.get(name, (0.0, 0, None))[1] for name in kin)
        if count > most:
            misses.append(f"{count:.0f} {check} violations in the final report")
    if drc:
        misses.append(f"{drc} router DRC violations")
    lines.append("sign-off               " + ("met" if not misses else "missed: " + "; ".join(misses)))
    return "\n".join(lines) + "\n", misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="WORK_HOME of the run")
    parser.add_argument("top")
    parser.add_argument("--build", required=True, help="build of the run, as the allowances name it")
    parser.add_argument("--allowances", type=Path, default=ALLOWANCES)
    parser.add_argument("--summary", type=Path)
    args = parser.parse_args()
    allowed = read_allowances(args.allowances, "pnr", args.build, args.top)
    try:
        summary, misses = summarize(args.work, args.top, allowed)
    except Missing as error:
        sys.exit(f"{args.top}: {error}")
    print(summary, end="")
    if args.summary:
        args.summary.write_text(summary)
    if misses:
        sys.exit(f"{args.top}: sign-off missed: " + "; ".join(misses))


if __name__ == "__main__":
    main()
