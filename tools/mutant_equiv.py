#!/usr/bin/env python3
"""Prove mutant rows equivalent: a unit (or a harness of formal/mutants) and its
mutant copy are synthesized alike and eqcheck compares the two netlists from
reset."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
PLATFORM = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/lib/NLDM"
LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    # RAM macros last, since the first library sets the time unit
    "fakeram7_2048x39.lib", "fakeram7_256x32.lib", "fakeregfile_128x64.lib",
]
# The RAM macros stay black boxes and are compared at their pins. Their
# libraries are in ns, so they come after the cells, whose first file sets ps.
LIBS += [f"{macro}.lib" for macro in ("fakeram7_2048x39", "fakeram7_256x32", "fakeregfile_128x64")]

# Registers without a reset power up alike in both copies (coupled), and the
# outputs are compared from the first cycle after reset for every input
# sequence. Only exit 0 is a proof.
JOB = """input_paths: ['in/golden.v', 'in/mutant.v']
verilog_design1_top: '{top}'
verilog_design2_top: '{top}'
liberty_files: [{libs}]
mode: reset
registers: free
reset: {{rst_n: 0}}
reset_cycles: 2
golden_x: free
unset_registers: coupled
clock: ['clk']
budget_wall_s: {budget}
threads: {threads}
report_json: 'report.json'
log_file: 'eqcheck.log'
"""


def find_row(table, ident):
    for line in table.read_text().splitlines():
        fields = line.split("\t")
        if fields[0] == ident:
            return fields
    sys.exit(f"{ident}: no such row in {table}")


def source_args(build, rtl):
    args = []
    for line in (ROOT / f"rtl/tad_{build}.f").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("#", "//")) or "/macros/" in line:
            continue
        if line.startswith("+incdir+"):
            for folder in filter(None, line[len("+incdir+"):].split("+")):
                args += ["-I", str(rtl / Path(folder).relative_to("rtl"))]
        else:
            args.append(str(rtl / Path(line).relative_to("rtl")))
    return args + [str(path) for path in sorted((ROOT / "formal/mutants").glob("*.v"))]


def synthesize(top, build, rtl, netlist, threads, log):
    libs = [arg for name in LIBS for arg in ("--lib", str(PLATFORM / name))]
    cmd = ["gatesyn", "--top", top, *libs, "--sdc", str(ROOT / "syn/tad.sdc"), "--same-polarity",
           "--threads", str(threads), "-o", str(netlist), *source_args(build, rtl)]
    done = subprocess.run(cmd, capture_output=True, text=True, env=dict(os.environ, TMPDIR="/tmp"))
    log.write_text(done.stdout + done.stderr)
    return done.returncode == 0 and netlist.exists()


def prove(args, ident, top):
    start = time.monotonic()
    _, _, path, number, old, new, _ = find_row(Path(args.table), ident)
    work = Path(args.out).resolve() / ident
    if work.exists():
        shutil.rmtree(work)
    inputs = work / "in"
    for side in ("golden", "mutant"):
        shutil.copytree(ROOT / "rtl", inputs / side / "rtl")

    # Mutant copy
    target = inputs / "mutant" / path
    lines = target.read_text().splitlines(keepends=True)
    line = lines[int(number) - 1]
    if line.strip() != old:
        print(f"{ident}: {path}:{number} no longer holds the old text")
        return "line gone"
    lines[int(number) - 1] = line[: len(line) - len(line.lstrip())] + new + "\n"
    target.write_text("".join(lines))

    for side in ("golden", "mutant"):
        if not synthesize(top, args.build, inputs / side / "rtl", inputs / f"{side}.v", args.threads,
                          work / f"synth_{side}.log"):
            print(f"{ident}: synthesis of the {side} copy failed, see {work / f'synth_{side}.log'}")
            return "not proved (synthesis failed)"
    libs = ", ".join(f"'{PLATFORM / name}'" for name in LIBS)
    (work / "job.yaml").write_text(JOB.format(top=top, libs=libs, budget=args.budget,
                                              threads=args.threads))

    # The checker runs in the job's folder, with its inputs one folder below
    done = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work, capture_output=True,
                          text=True)
    (work / "eqcheck.out").write_text(done.stdout + done.stderr)
    verdict = re.findall(r"Verdict: .*", done.stdout + done.stderr)
    verdict = verdict[-1] if verdict else f"no verdict, exit {done.returncode}"
    result = "equivalent" if done.returncode == 0 else "not proved"
    print(f"{ident} {path}:{number} in {top}: {result} ({verdict}, {time.monotonic() - start:.0f} s)")
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", help="space-separated id:unit pairs, such as 'm02:tad_cmd'")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default="large", choices=("large", "small"))
    parser.add_argument("--out", default=str(ROOT / "build/mutants-equiv"))
    parser.add_argument("--budget", type=int, default=1800, help="seconds per proof")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--results", help="file that gets one line per row: id and result")
    args = parser.parse_args()
    start = time.monotonic()
    pairs = [pair.split(":") for pair in args.rows.split()]
    results = [prove(args, ident, top) for ident, top in pairs]
    if args.results:
        Path(args.results).parent.mkdir(parents=True, exist_ok=True)
        Path(args.results).write_text("".join(f"{ident}\t{result}\n"
                                              for (ident, _), result in zip(pairs, results)))
    proved = results.count("equivalent")
    print(f"{proved} of {len(results)} rows proved equivalent in {time.monotonic() - start:.0f} s")
    if not results or proved != len(results):
        sys.exit(1)


if __name__ == "__main__":
    main()
