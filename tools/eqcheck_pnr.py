#!/usr/bin/env python3
"""Prove a routed netlist equal to the RTL, with the RAM macros compared at their pins."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
LIB_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/lib/NLDM"
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
MACROS = ["fakeram7_2048x39", "fakeram7_256x32", "fakeregfile_128x64"]

# Taps, fillers and decaps have no logic pins and no function in the libraries
PHYSICAL_CELLS = ["TAPCELL_*", "FILLER*", "DECAP*"]

# Registers pair freely and each power-up of the netlist must act as one of
# the RTL's. Only exit 0 is a proof.
JOB = """input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '{top}'
verilog_design2_top: '{top}'
liberty_files: [{libs}]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
ignored_cells: [{ignored}]
hints: ['in/stages']
budget_wall_s: {budget}
threads: {threads}
report_json: 'report.json'
log_file: 'eqcheck.log'
"""

# With registers free, no register that drives a clear has a partner of its
# own, so the control rule stops at the first reset synchronizer of a unit.
# For such units the rule is off and the controls must be plain instead:
# every clear comes from one input or the end of one synchronizer through
# buffers and inverters, which leaves no room for a glitch.
PLAIN_CONTROLS = """control_rule: off
controls: plain
"""


def sources(build):
    words = []
    for line in (ROOT / f"rtl/tad_{build}.f").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("#", "//")) or "/macros/" in line:
            continue
        if line.startswith("+incdir+"):
            for folder in filter(None, line[len("+incdir+"):].split("+")):
                words += ["-I", str(ROOT / folder)]
        else:
            words.append(str(ROOT / line))
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="routed netlist")
    parser.add_argument("stages", help="stages folder of the synthesis run that fed the layout")
    parser.add_argument("--build", default="small", choices=("large", "small"))
    parser.add_argument("--top", default="tad_top")
    parser.add_argument("--out", default=str(ROOT / "build/eqcheck-small"))
    parser.add_argument("--budget", type=int, default=3600, help="seconds")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--plain-controls", action="store_true",
                        help="for units with a reset synchronizer of their own")
    args = parser.parse_args()

    # The checker refuses links and inputs beside its job, so everything is
    # copied one folder below a real working folder.
    work = Path(os.path.realpath(args.out))
    if work.exists():
        shutil.rmtree(work)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    shutil.copyfile(args.netlist, inputs / "net.v")
    shutil.copytree(args.stages, inputs / "stages")

    libs = [LIB_DIR / name for name in CELL_LIBS] + [LIB_DIR / f"{m}.lib" for m in MACROS]
    reference = ["gatesyn", "ref", "--top", args.top, *[w for lib in libs for w in ("--lib", str(lib))],
                 *[w for m in MACROS for w in ("--blackbox", m)], "-o", str(inputs / "ref.v"),
                 "--findings", str(work / "ref.found"), *sources(args.build)]
    done = subprocess.run(reference, cwd=ROOT, capture_output=True, text=True,
                          env=dict(os.environ, TMPDIR="/tmp"))
    (work / "ref.log").write_text(done.stdout + done.stderr)
    if done.returncode != 0 or not (inputs / "ref.v").exists():
        sys.exit(f"reference of {args.top} failed, see {work / 'ref.log'}")

    job = JOB.format(top=args.top, libs=", ".join(f"'{lib}'" for lib in libs),
                     ignored=", ".join(f"'{cell}'" for cell in PHYSICAL_CELLS),
                     budget=args.budget, threads=args.threads)
    if args.plain_controls:
        job += PLAIN_CONTROLS
    (work / "job.yaml").write_text(job)
    done = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work, capture_output=True,
                          text=True)
    (work / "eqcheck.out").write_text(done.stdout + done.stderr)
    verdict = re.findall(r"Verdict: .*", done.stdout + done.stderr)
    verdict = verdict[-1] if verdict else f"no verdict line, exit {done.returncode}"
    print(f"eqcheck {args.top} ({args.build}): exit {done.returncode}, {verdict}")
    if done.returncode != 0:
        sys.exit(1)


if __name__ == "__main__":
    main()
