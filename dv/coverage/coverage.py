#!/usr/bin/env python3
"""Runs the top-level tests on the Verilator models and reports coverage per unit."""

import argparse
import collections
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TARGET_LINE = 90.0
TARGET_BRANCH = 90.0

# Units in report order, and the module prefixes that belong to each
UNITS = [
    ("tad_csr", ["tad_csr"]),
    ("tad_cmd", ["tad_cmd"]),
    ("tad_dma", ["tad_dma"]),
    ("tad_spm", ["tad_spm", "tad_secded72"]),
    ("tad_opf", ["tad_opf"]),
    ("tad_mac", ["tad_mac", "tad_array"]),
    ("tad_acc", ["tad_acc", "tad_secded39"]),
    ("tad_ppu", ["tad_ppu"]),
    ("tad_res", ["tad_res"]),
    ("tad_safe", ["tad_safe"]),
]

# Modules without a unit prefix go to the unit of the tad_top instance above them
INSTANCES = {
    "u_csr": "tad_csr", "u_cmd": "tad_cmd", "u_dma": "tad_dma", "u_spm": "tad_spm",
    "u_opf": "tad_opf", "u_array": "tad_mac", "u_acc": "tad_acc", "u_ppu": "tad_ppu",
}


def unit_of(module, hier):
    base = module.split("__")[0]
    for unit, prefixes in UNITS:
        for prefix in prefixes:
            if base == prefix or base.startswith(prefix + "_"):
                return unit
    match = re.match(r"tb_top\.dut\.(u_[a-z]+)", hier)
    if match and match.group(1) in INSTANCES and "*" not in hier[:match.end()]:
        return INSTANCES[match.group(1)]
    if hier.startswith("tb_top.dut"):
        return "shared"
    return None


def read_points(path):
    """Returns a list of dicts, one per coverage point, with its count."""
    points = []
    with open(path, errors="replace") as data:
        for line in data:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    """Entries are (file, line, kind, instance, reason). kind is line, branch or all,
    or the point's own kind (if, else, cond_then ...); bin entries name a bin."""
    entries = []
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition("|")
            words = where.split()
            if len(words) not in (2, 3) or not reason.strip():
                sys.exit("%s:%d: expected 'place kind [instance] | reason'" % (path, number))
            place, kind = words[:2]
            instance = words[2] if len(words) == 3 else None
            if kind == "bin":
                entries.append((place, None, kind, None, reason.strip()))
                continue
            name, _, row = place.rpartition(":")
            if not row.isdigit():
                sys.exit("%s:%d: expected file:line" % (path, number))
            entries.append((name, int(row), kind, instance, reason.strip()))
    return entries


def excluded(point, entries, used):
    name = os.path.basename(point.get("f", ""))
    row = int(point.get("l", "0"))
    for index, (file_name, line, kind, instance, _) in enumerate(entries):
        if kind == "bin" or file_name != name or line != row:
            continue
        if kind not in ("all", point["t"], point.get("o")):
            continue
        if instance and point.get("h") != instance:
            continue
        used.add(index)
        return True
    return False


def write_run_list(list_path, out_path, builds, large_all):
    """The small model runs every test listed for it. The large model runs the tests
    listed for the large build alone, or with large_all every test listed for it."""
    runs = []
    skipped = []
    with open(list_path) as listing, open(out_path, "w") as out:
        for line in listing:
            body = line.split("#")[0]
            known = ""
            if "known:" in body:
                body, known = body.split("known:", 1)
                known = " known:" + known.rstrip("\n")
            words = body.split()
            if not words:
                continue
            listed = words[1:] or ["large", "small"]
            if large_all:
                targets = [build for build in ("small", "large") if build in listed]
            else:
                targets = ["small" if "small" in listed else "large"]
            for build in targets:
                if build not in builds:
                    skipped.append((words[0], build))
                    continue
                out.write("%s %s%s\n" % (words[0], build, known))
                runs.append((words[0], build, bool(known)))
    return runs, skipped


def run_tests(args, run_list):
    sim = " ".join([
        os.path.join(args.out, "{build}", "obj", "Vtb_top"),
        "+verilator+coverage+file+{out}/coverage.dat",
        "+verilator+seed+%d" % args.seed,
        "+verilator+rand+reset+2",
    ])
    env = dict(os.environ, TAD_SIM=sim, TAD_SIM_RANDOM="")
    command = [sys.executable, os.path.join(ROOT, "dv", "run_test.py"), "--list", run_list,
               "--out", os.path.join(args.out, "tests"), "--jobs", str(args.jobs),
               "--timeout", str(args.timeout)]
    start = time.time()
    result = subprocess.run(command, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(args.out, "tests.log"), "w") as log:
        log.write(result.stdout)
    return result.returncode, result.stdout, time.time() - start


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def line_branch_report(points, entries, used, lines):
    """Adds the unit table of one build to lines; returns the units below target and the holes."""
    totals = collections.OrderedDict((unit, {"line": [0, 0], "branch": [0, 0]})
                                     for unit, _ in UNITS + [("shared", None)])
    holes = collections.defaultdict(list)
    skipped = 0
    for point in points:
        kind = point.get("t")
        if kind not in ("line", "branch"):
            continue
        if not point.get("f", "").startswith("rtl/"):
            continue
        module = point.get("page", "/").split("/", 1)[1]
        unit = unit_of(module, point.get("h", ""))
        if unit is None:
            continue
        if excluded(point, entries, used):
            skipped += 1
            continue
        totals[unit][kind][1] += 1
        if point["count"]:
            totals[unit][kind][0] += 1
        else:
            holes[unit].append((os.path.basename(point.get("f", "")), int(point.get("l", "0")),
                                kind, point.get("o", "")))

    below = []
    lines.append("%-9s %22s %22s" % ("unit", "line (target 90%)", "branch (target 90%)"))
    for unit, kinds in totals.items():
        line_hit, line_total = kinds["line"]
        branch_hit, branch_total = kinds["branch"]
        if not line_total and not branch_total:
            continue
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        mark = ""
        if unit != "shared" and (line_pct < TARGET_LINE or branch_pct < TARGET_BRANCH):
            below.append(unit)
            mark = "  BELOW TARGET"
        lines.append("%-9s %6.1f%% (%5d/%5d) %6.1f%% (%5d/%5d)%s" % (
            unit, line_pct, line_hit, line_total, branch_pct, branch_hit, branch_total, mark))
    lines.append("%d points excluded (exclusions file)" % skipped)
    return below, holes


def bin_report(points, entries, used, lines):
    """Counts the cover point bins; a group with a cross counts its cross bins only."""
    groups = collections.OrderedDict()
    for point in points:
        if point.get("t") != "covergroup":
            continue
        name = point.get("h", "")
        group = name.split(".")[0]
        groups.setdefault(group, []).append((name, point.get("cross") == "1", point["count"]))

    waived = {place for place, _, kind, _, _ in entries if kind == "bin"}
    for index, (place, _, kind, _, _) in enumerate(entries):
        if kind == "bin" and any(place == name for bins in groups.values() for name, _, _ in bins):
            used.add(index)
    hit_total = goal_total = 0
    missed = []
    lines.append("")
    lines.append("%-20s %s" % ("covergroup", "bins hit"))
    for group, bins in groups.items():
        has_cross = any(cross for _, cross, _ in bins)
        goals = [(name, count) for name, cross, count in bins
                 if cross == has_cross and name not in waived]
        hits = sum(1 for _, count in goals if count)
        hit_total += hits
        goal_total += len(goals)
        lines.append("%-20s %d of %d" % (group, hits, len(goals)))
        missed += [name for name, count in goals if not count]
    lines.append("%-20s %d of %d" % ("all", hit_total, goal_total))
    if missed:
        lines.append("")
        lines.append("bins no test hits:")
        lines += ["  " + name for name in missed]
    return goal_total, missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "list.txt"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage",
                                                              "exclusions.txt"))
    parser.add_argument("--builds", nargs="+", default=["small", "large"])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--large-all", action="store_true",
                        help="run every test listed for the large build on the large model")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of an earlier run")
    parser.add_argument("--coverage-tool", default="verilator_coverage")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)

    failed = []
    for build in args.builds:
        if not os.path.exists(os.path.join(args.out, build, "obj", "Vtb_top")):
            failed.append("no %s model in %s" % (build, args.out))
    if failed:
        print("\n".join(failed))
        return 1

    # Tests
    run_list = os.path.join(args.out, "list.txt")
    runs, skipped = write_run_list(args.list, run_list, args.builds, args.large_all)
    lines = []
    for test, build in skipped:
        lines.append("not run: %s on the %s model" % (test, build))
    for build in args.builds:
        timing = os.path.join(args.out, build, "build.time")
        if os.path.exists(timing):
            lines.append(open(timing).read().strip())
    if not args.report_only:
        code, output, seconds = run_tests(args, run_list)
        print(output, end="")
        lines.append("tests: %d runs in %.0f s with %d jobs" % (len(runs), seconds, args.jobs))
        if code:
            failed.append("a test failed (%s)" % os.path.join(args.out, "tests.log"))

    # Merge, per build and over both
    files = collections.OrderedDict((build, []) for build in args.builds)
    for test, build, known in runs:
        path = os.path.join(args.out, "tests", build, test, "coverage.dat")
        if os.path.exists(path):
            files[build].append(path)
        elif known:
            lines.append("no coverage data from the known failure %s (%s)" % (test, build))
        else:
            lines.append("no coverage data: %s (%s)" % (test, build))
            failed.append("no coverage data from %s (%s)" % (test, build))
    every_file = [path for paths in files.values() for path in paths]
    if not every_file:
        print("no coverage data")
        return 1
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run([args.coverage_tool, "--write", merged] + every_file, check=True,
                   stdout=subprocess.DEVNULL)
    annotated = os.path.join(args.out, "annotated")
    subprocess.run([args.coverage_tool, "--annotate", annotated, "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    # Line and branch report of each build's own runs
    entries = read_exclusions(args.exclusions)
    used = set()
    below = []
    holes_files = []
    for build, paths in files.items():
        lines.append("")
        if not paths:
            lines.append("%s build: no coverage data" % build)
            failed.append("no coverage data from the %s build" % build)
            continue
        build_merged = os.path.join(args.out, "merged_%s.dat" % build)
        subprocess.run([args.coverage_tool, "--write", build_merged] + paths, check=True,
                       stdout=subprocess.DEVNULL)
        lines.append("%s build: coverage of %d runs" % (build, len(paths)))
        build_below, holes = line_branch_report(read_points(build_merged), entries, used, lines)
        below += ["%s (%s)" % (unit, build) for unit in build_below]
        holes_path = os.path.join(args.out, "holes_%s.txt" % build)
        with open(holes_path, "w") as out:
            for unit in holes:
                for file_name, line, kind, what in sorted(holes[unit]):
                    out.write("%s %s:%d %s %s\n" % (unit, file_name, line, kind, what))
        holes_files.append(holes_path)

    # Cover point bins over every run
    goal_total, missed = bin_report(read_points(merged), entries, used, lines)
    if not goal_total:
        failed.append("no cover point bins in the data")
    if missed:
        failed.append("%d cover point bins hit by no test and not excluded" % len(missed))
    stale = [entry for index, entry in enumerate(entries) if index not in used]
    for file_name, line, kind, _, _ in stale:
        failed.append("exclusion matches no point: %s:%s %s" % (file_name, line, kind))

    lines.append("")
    lines.append("holes by line: %s, annotated sources: %s" % (", ".join(holes_files), annotated))
    if below:
        failed.append("below target: %s" % ", ".join(below))
    lines += ["FAIL " + reason for reason in failed]

    with open(os.path.join(args.out, "report.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
