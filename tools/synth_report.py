#!/usr/bin/env python3
"""Sum up one synthesis run: slack, area per unit and the safety share."""

import argparse
import re
import sys
from pathlib import Path

UNITS = [
    "tad_csr", "tad_cmd", "tad_dma", "tad_spm", "tad_opf", "tad_array",
    "tad_acc", "tad_ppu", "tad_safe", "tad_res",
]

# Residue, ECC, parity and lockstep modules, by name, so a new tad_res_* or
# tad_safe_* module counts without an edit here. tools/synth.tcl keeps the
# same names. tad_safe holds the alarm logic, the delayed lockstep copies with
# their comparators and the burst tracker, and tad_res the residue alarm
# collector and the self-test, so each unit counts as a whole. The background
# scrub of tad_spm is counted whole as well.
SAFETY = re.compile(r"^(tad_res\w*|tad_secded\w+|tad_[a-z]+_res_\w+|tad_safe\w*|tad_spm_scrub)$")
MACRO = re.compile(r"^(fakeram|fakeregfile)")
FLOP = re.compile(r"^\s+((?:DFF|SDF|DHL|DLL)\w*)\s+(\\\S+|\S+)\s*\(")
REGS = Path(__file__).resolve().parent.parent / "syn" / "safety_regs.txt"
ALLOWANCES = Path(__file__).resolve().parent.parent / "syn" / "allowances.txt"
SHARE_LIMIT = 15.0


def read_allowances(path, build, top):
    """Known setup miss of this run from syn/allowances.txt: (least slack, most ends, reason)."""
    if not path.exists():
        return None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split(None, 6)
        if len(fields) < 7:
            sys.exit(f"{path}:{number}: expected step, build, unit, check, slack, ends and reason")
        if fields[:4] == ["synth", build, top, "setup"]:
            return float(fields[4]), int(fields[5]), fields[6]
    return None


def base_name(module):
    """Module name without the tags of a kept copy (m__hash, m$v1, m$1)."""
    return re.sub(r"(\$v?\d+|__[0-9a-f]+)+$", "", module.lstrip("\\"))


def read_usage(path):
    """Own standard-cell area, macro area and submodules of every module."""
    modules = {}
    current = None
    in_subs = False
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            current = None if name == "design hierarchy" else name
            if current:
                modules[current] = {"cells": 0.0, "macros": 0.0, "subs": []}
            in_subs = False
            continue
        if current is None:
            continue
        if re.match(r"^\s*\d+\s+-\s+submodules$", line):
            in_subs = True
            continue
        sub = re.match(r"^\s*(\d+)\s+-\s+(\S+)$", line)
        if in_subs and sub:
            modules[current]["subs"].append((sub.group(2), int(sub.group(1))))
            continue
        cell = re.match(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if cell and cell.group(3) != "cells":
            key = "macros" if MACRO.match(cell.group(3)) else "cells"
            modules[current][key] += float(cell.group(2))
    return modules


def hier_area(modules, name, key, memo):
    if (name, key) not in memo:
        entry = modules[name]
        memo[(name, key)] = entry[key] + sum(
            count * hier_area(modules, sub, key, memo) for sub, count in entry["subs"])
    return memo[(name, key)]


def safety_area(modules, name, memo, totals, mult=1):
    """Area of the outermost safety instances below a module."""
    area = 0.0
    for sub, count in modules[name]["subs"]:
        if SAFETY.match(base_name(sub)):
            part = count * mult * hier_area(modules, sub, "cells", memo)
            total = totals.setdefault(base_name(sub), [0, 0.0])
            total[0] += count * mult
            total[1] += part
            area += part
        else:
            area += safety_area(modules, sub, memo, totals, count * mult)
    return area


def read_patterns(path):
    """Register patterns of syn/safety_regs.txt: unit, name, bits of each word, reason."""
    patterns = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = line.split(None, 3)
        bits = re.fullmatch(r"all|(\d+)-(\d+)(?:/(\d+))?", fields[2]) if len(fields) == 4 else None
        if not bits:
            sys.exit(f"{path}:{number}: expected unit, register, bits and reason")
        low, high, word = (None, None, None) if fields[2] == "all" else (
            int(bits.group(1)), int(bits.group(2)), int(bits.group(3)) if bits.group(3) else None)
        patterns.append({"unit": fields[0], "regex": re.compile(fields[1]), "text": fields[1],
                         "low": low, "high": high, "word": word, "reason": fields[3],
                         "line": number, "bits": 0, "area": 0.0})
    return patterns


def cell_areas(modules_path):
    """Area of one cell of each type, from the per-module usage."""
    areas = {}
    for line in modules_path.read_text().splitlines():
        cell = re.match(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if cell and cell.group(3) != "cells" and int(cell.group(1)) > 0:
            areas.setdefault(cell.group(3), float(cell.group(2)) / int(cell.group(1)))
    return areas


def read_flops(netlist):
    """Flip-flop instances of each module of the netlist: (register bit name, cell type)."""
    flops = {}
    module = None
    with netlist.open() as text:
        for line in text:
            if line.startswith("module "):
                module = line.split()[1].split("(")[0].lstrip("\\")
                flops[module] = []
                continue
            if "DFF" not in line and "DHL" not in line and "DLL" not in line:
                continue
            match = FLOP.match(line)
            if match and module:
                name = match.group(2).lstrip("\\")
                name = re.sub(r"\$_[A-Z0-9_]+$", "", name)
                flops[module].append((name, match.group(1)))
    return flops


def outer_instances(modules, top):
    """Instances of every module that sit outside all safety modules."""
    count = {top: 1}
    for name in hier_order(modules, top):
        for sub, number in modules[name]["subs"]:
            if not SAFETY.match(base_name(sub)):
                count[sub] = count.get(sub, 0) + count.get(name, 0) * number
    return count


def hier_order(modules, top):
    """Modules below top, parents before children."""
    order = []
    seen = set()

    def visit(name):
        if name in seen:
            return
        seen.add(name)
        for sub, _ in modules[name]["subs"]:
            if not SAFETY.match(base_name(sub)):
                visit(sub)
        order.append(name)

    visit(top)
    return order[::-1]


def register_safety(modules, flops, areas, patterns, top):
    """Area of the flip-flops of non-safety modules that the patterns name."""
    instances = outer_instances(modules, top)
    errors = []
    for module, count in instances.items():
        unit = base_name(module)
        for name, cell in flops.get(module, []):
            hits = [p for p in patterns if p["unit"] == unit and p["regex"].fullmatch(name)]
            if len(hits) > 1:
                errors.append(f"{module} {name} matches lines {', '.join(str(p['line']) for p in hits)}")
                continue
            if not hits:
                continue
            pattern = hits[0]
            if pattern["low"] is not None:
                index = re.search(r"\[(\d+)\]$", name)
                if not index:
                    errors.append(f"{module} {name} has no bit index for line {pattern['line']}")
                    continue
                bit = int(index.group(1)) % (pattern["word"] or (1 << 30))
                if not pattern["low"] <= bit <= pattern["high"]:
                    continue
            if cell not in areas:
                errors.append(f"no area for cell {cell}")
                continue
            pattern["bits"] += count
            pattern["area"] += count * areas[cell]
    for pattern in patterns:
        if pattern["bits"] == 0:
            errors.append(f"line {pattern['line']} ({pattern['unit']} {pattern['text']}) "
                          "matches no flip-flop")
    return errors


def unkept_safety(modules, file_list, top):
    """Safety modules that a unit instantiates but the synthesized hierarchy lacks.

    A safety module that only other safety modules instantiate is flattened
    into them by tools/synth.tcl and counted with them, so it is not looked for.
    """
    users = {}
    for line in file_list.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("#", "//", "+")) or "/macros/" in line:
            continue
        module = None
        for text in Path(line).read_text().splitlines():
            header = re.match(r"^\s*module\s+(\w+)", text)
            if header:
                module = header.group(1)
                continue
            child = re.match(r"^\s*(\w+)\s+(?:#\s*\(|\w+\s*\()", text)
            if child and module:
                users.setdefault(child.group(1), set()).add(module)
    below = {top}
    grown = True
    while grown:
        grown = False
        for child, parents in users.items():
            if child not in below and parents & below:
                below.add(child)
                grown = True
    kept = {base_name(name) for name in modules}
    return sorted(child for child, parents in users.items()
                  if child in below and SAFETY.match(child) and child not in kept
                  and any(parent in below and not SAFETY.match(parent) for parent in parents))


def read_failing(path):
    """Failing endpoints of the ideal-clock timing, counted by unit instance."""
    failing = {}
    pattern = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match and float(match.group(2)) < 0:
            end = match.group(1)
            group = re.split(r"[./]", end)[0] if re.search(r"[./]", end) else "(ports)"
            failing[group] = failing.get(group, 0) + 1
    return failing


def read_unit_paths(path):
    """Worst path into each top-level instance, from the per-unit reports."""
    paths = {}
    group = None
    for line in path.read_text().splitlines():
        header = re.match(r"^Unit (\S+)$", line)
        if header:
            group = header.group(1)
            paths[group] = None
            continue
        if group and paths[group] is None and line.strip() == "no path is found":
            paths[group] = [float("inf"), "-", "no timed path"]
            continue
        end = re.match(r"^Endpoint (\S+), slack (-?[\d.]+)", line)
        if end and group and paths[group] is None:
            paths[group] = [float(end.group(2)), "-", end.group(1)]
            continue
        start = re.match(r"^Startpoint (\S+),", line)
        if start and group and paths[group] and paths[group][1] == "-":
            paths[group][1] = start.group(1)
    missing = [name for name, found in paths.items() if found is None]
    if missing or not paths:
        sys.exit(f"{path}: no timed path for {', '.join(missing) or 'any unit'}")
    return {name: tuple(found) for name, found in paths.items()}


def read_estimate(path):
    """Latest path of each module by the layout estimate."""
    paths = {}
    module = None
    pattern = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)")
    for line in path.read_text().splitlines():
        header = re.match(r"^Module (\S+):", line)
        if header:
            module = header.group(1)
            continue
        match = pattern.match(line)
        if match and module:
            slack = float(match.group(3))
            if module not in paths or slack < paths[module][0]:
                paths[module] = (slack, match.group(1), match.group(2))
    return paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run_dir", type=Path)
    parser.add_argument("--top", default="tad_top")
    parser.add_argument("--log", type=Path)
    parser.add_argument("--regs", type=Path, default=REGS)
    parser.add_argument("--sources", type=Path, help="file list of the run, to find safety modules not kept")
    parser.add_argument("--build", required=True, help="build of the run, as the allowances name it")
    parser.add_argument("--allowances", type=Path, default=ALLOWANCES)
    args = parser.parse_args()
    run = args.run_dir
    out = []

    # Timing
    if args.log and args.log.exists():
        for line in args.log.read_text().splitlines():
            if re.search(r"\[FLOW-04[02]\]", line):
                out.append("estimate: " + line.split("] ", 1)[1])
    worst = None
    for line in (run / "results.txt").read_text().splitlines():
        if re.match(r"^(worst|total negative) slack ", line):
            out.append(f"ideal-clock timing: {line}")
        value = re.match(r"^worst slack (-?[\d.]+)$", line)
        if value:
            worst = float(value.group(1))
    failing = read_failing(run / "endpoints.txt")
    listed = len((run / "endpoints.txt").read_text().splitlines())
    out.append(f"ideal-clock failing endpoints: {sum(failing.values())}"
               f" (of the worst {listed} listed)")
    estimate = read_estimate(run / "estimate.txt")
    unit_paths = read_unit_paths(run / "unit_paths.txt")

    # Area
    modules = read_usage(run / "cell_usage.txt")
    memo = {}
    total = hier_area(modules, args.top, "cells", memo)
    macros = hier_area(modules, args.top, "macros", memo)
    out.append(f"standard-cell area {total:.1f} um2, macro area {macros:.1f} um2")
    out.append("")

    # Units
    rows = {}
    totals = {}
    for sub, count in modules[args.top]["subs"]:
        unit = base_name(sub)
        area = count * hier_area(modules, sub, "cells", memo)
        if SAFETY.match(unit):
            inner = area
            entry = totals.setdefault(unit, [0, 0.0])
            entry[0] += count
            entry[1] += area
        else:
            inner = safety_area(modules, sub, memo, totals, count)
        row = rows.setdefault(unit, [0.0, 0.0])
        row[0] += area
        row[1] += inner
    out.append(f"{'unit':16} {'cells um2':>10} {'share':>6} {'safety um2':>10}"
               f" {'ideal ps':>9} {'failing':>7}")
    for unit, (area, inner) in rows.items():
        instance = "u_" + unit[len("tad_"):]
        ideal = unit_paths.get(instance)
        ideal = f"{ideal[0]:.1f}" if ideal else "-"
        out.append(f"{unit:16} {area:10.1f} {100 * area / total:5.1f}% {inner:10.1f}"
                   f" {ideal:>9} {failing.get(instance, 0):7}")
    own = modules[args.top]["cells"]
    out.append(f"{'top glue':16} {own:10.1f} {100 * own / total:5.1f}%")
    out.append("")

    # Safety share
    # Modules counted whole, then the safety bits that other units hold in
    # their own registers, found by name in the netlist
    module_total = sum(area for _, area in totals.values())
    out.append(f"safety modules {module_total:.1f} um2 = {100 * module_total / total:.2f}%"
               " of standard-cell area, counted as:")
    for name, (count, area) in sorted(totals.items(), key=lambda item: -item[1][1]):
        out.append(f"  {name:22} {count:6} instances {area:10.1f} um2")
    patterns = read_patterns(args.regs)
    errors = register_safety(modules, read_flops(run / f"{args.top}.v"),
                             cell_areas(run / "cell_usage.txt"), patterns, args.top)
    if args.sources:
        errors += [f"safety module {name} is not kept in the hierarchy, so its area is not counted"
                   for name in unkept_safety(modules, args.sources, args.top)]
    register_total = sum(p["area"] for p in patterns)
    out.append(f"safety bits in the registers of other units {register_total:.1f} um2 = "
               f"{100 * register_total / total:.2f}%, counted as:")
    for pattern in sorted(patterns, key=lambda p: -p["area"]):
        out.append(f"  {pattern['unit']:9} {pattern['bits']:6} bits {pattern['area']:9.1f} um2  "
                   f"{pattern['reason']}")
    safety_total = module_total + register_total
    share = 100 * safety_total / total
    out.append(f"safety logic {safety_total:.1f} um2 = {share:.2f}% of standard-cell area")
    out.append("not counted: check bits and residues stored in RAM macros, and residue logic"
               " written inline in other units")
    out.append(f"target: safety logic under {SHARE_LIMIT:.0f}%: {'met' if share < SHARE_LIMIT else 'missed'}")
    for error in errors:
        out.append(f"error: {error}")
    out.append("")

    # Sign-off: the share under its limit, and no negative slack or failing
    # endpoint beyond a known miss of syn/allowances.txt
    misses = []
    if share >= SHARE_LIMIT:
        misses.append(f"safety share {share:.2f}%, not under {SHARE_LIMIT:.0f}%")
    ends = sum(failing.values())
    allowed = read_allowances(args.allowances, args.build, args.top)
    if worst is None:
        misses.append("no timed path, so the worst slack is unknown")
    elif worst < 0 or ends:
        least, most, reason = allowed or (0.0, 0, None)
        if worst < least or ends > most:
            misses.append(f"worst setup slack {worst:.1f} ps, {ends} failing endpoints")
        else:
            out.append(f"allowed: worst setup slack {worst:.1f} ps, {ends} failing endpoints"
                       f" (at most {least:.1f} ps and {most}: {reason})")
    out.append("sign-off: " + ("met" if not misses else "missed: " + "; ".join(misses)))
    out.append("")

    # Paths
    out.append("latest path by the layout estimate:")
    for slack, start, end in sorted(estimate.values()):
        out.append(f"  {slack:8.1f} ps  {start} -> {end}")
    out.append("worst ideal-clock path into each unit:")
    for name, (slack, start, end) in sorted(unit_paths.items(), key=lambda item: item[1][0]):
        out.append(f"  {slack:8.1f} ps  {name:14} {start} -> {end}")

    text = "\n".join(out) + "\n"
    (run / "summary.txt").write_text(text)
    sys.stdout.write(text)
    if errors:
        sys.exit(f"{args.regs}: {len(errors)} errors in the register count")
    if misses:
        sys.exit("synthesis sign-off missed: " + "; ".join(misses))


if __name__ == "__main__":
    main()
