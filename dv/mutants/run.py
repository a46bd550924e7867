#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test.

A row is killed when its test fails. A row whose line no longer matches, or
whose copy does not build, is reported and fails the run, because the table
must then be edited by hand. A wall-clock time-out is no kill.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def rows(table):
    for line in table.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        ident, kind, path, number, old, new, test = line.split("\t")
        yield ident, path, int(number), old, new, test


def make_copy(work, path, number, old, new):
    rtl = work / "rtl"
    if rtl.exists():
        shutil.rmtree(rtl)
    shutil.copytree(ROOT / "rtl", rtl)
    target = work / path
    lines = target.read_text().splitlines(keepends=True)
    if lines[number - 1].strip() != old:
        return "line gone"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new + "\n"
    target.write_text("".join(lines))
    for build in ("large", "small"):
        text = (ROOT / f"rtl/tad_{build}.f").read_text()
        (work / f"tad_{build}.f").write_text(re.sub(r"(^|\+incdir\+)rtl/", rf"\g<1>{rtl}/", text, flags=re.M))
    return None


BUILD_ERROR = re.compile(r"^\S+:\d+:(\d+:)? error:", re.M)


def run_test(work, test, timeout):
    sim = os.environ["TAD_SIM"]
    env = dict(os.environ)
    if test.startswith("top:"):
        env["TAD_SIM"] = f"{sim} -f {work}/tad_{{build}}.f -f dv/tb/tb.f --top tb_top --seed 1"
        cmd = [sys.executable, str(ROOT / "dv/run_test.py"), test[4:], "--build", "large",
               "--out", str(work / "top"), "--jobs", "1"]
    else:
        unit, build = re.match(r"unit-(\w+)-(\w+)", test).groups()
        cmd = sim.split() + ["-f", str(work / f"tad_{build}.f"), "-f", f"dv/{unit}/tb_{unit}.f",
                             "--top", f"tb_{unit}", "--seed", "1"]
        # A unit with a vector generator reads its vectors from the work folder
        generator = ROOT / "dv" / unit / "gen_vectors.py"
        if generator.exists():
            subprocess.run([sys.executable, str(generator), "--out", str(work / "vectors")], cwd=ROOT,
                           check=True, capture_output=True)
            cmd.append(f"+VECDIR={work / 'vectors'}")
    try:
        done = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return "survived (wall-clock time-out, no kill)"
    log = done.stdout + done.stderr
    for sim_log in (work / "top").glob("*/*/sim.log") if test.startswith("top:") else []:
        log += sim_log.read_text(errors="replace")
    (work / "test.log").write_text(log)
    if BUILD_ERROR.search(log):
        return "does not build"
    if done.returncode != 0:
        return "killed"
    return "survived"


def one(args, row):
    ident, path, number, old, new, test = row
    work = Path(args.out) / ident
    work.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    result = make_copy(work, path, number, old, new) or run_test(work, test, args.timeout)
    seconds = time.monotonic() - start
    return f"{ident} {path}:{number} {test}: {result} ({seconds:.0f} s)", result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--units", required=True, help="space-separated tests whose rows run")
    parser.add_argument("--subset", action="store_true",
                        help="let rows whose test is not in --units go unrun instead of failing")
    parser.add_argument("--out", default=str(ROOT / "build/mutants"))
    parser.add_argument("--results", help="file that gets one line per row: id and result")
    parser.add_argument("--timeout", type=int, default=3000, help="seconds per row; a time-out is no kill")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--waivers", default=str(ROOT / "dv/mutants/waivers.tsv"))
    args = parser.parse_args()
    enabled = set(args.units.split())
    table = list(rows(Path(args.table)))
    todo = [row for row in table if row[5] in enabled]
    unrun = [row for row in table if row[5] not in enabled]
    if not todo:
        sys.exit("no mutant ran")
    start = time.monotonic()
    # Each row is reported as it ends too, so a run stopped early still shows its rows
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(one, args, row) for row in todo]
        for done in concurrent.futures.as_completed(futures):
            print(f"done: {done.result()[0]}", file=sys.stderr, flush=True)
        results = [future.result() for future in futures]
    elapsed = time.monotonic() - start
    waivers = {}
    for line in Path(args.waivers).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            ident, status, reason = line.split("\t")
            waivers[ident] = (status, reason)
    failed = 0
    listed = 0
    for (line, result), row in zip(results, todo):
        killed = result == "killed"
        status = waivers.get(row[0], (None, None))[0]
        if killed:
            print(line + (" (listed as a survivor: remove it from waivers.tsv)" if status else ""))
        elif status:
            listed += 1
            print(f"{line} [{status.upper()}] {waivers[row[0]][1]}")
        else:
            failed += 1
            print(line)
    for row in unrun:
        print(f"{row[0]} {row[1]}:{row[2]} {row[5]}: not run, its test is not in --units")
    if not args.subset:
        failed += len(unrun)
    if args.results:
        with open(args.results, "w") as out:
            for (_, result), row in zip(results, todo):
                out.write(f"{row[0]}\t{result}\n")
            for row in unrun:
                out.write(f"{row[0]}\tnot run\n")
    killed = sum(1 for _, result in results if result == "killed")
    print(f"{len(todo)} of {len(table)} rows run: {killed} killed, {listed} survived as listed in waivers.tsv, "
          f"{failed} failed, {elapsed / 60:.1f} min on {args.jobs} jobs")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
