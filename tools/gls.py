#!/usr/bin/env python3
"""Top-level tests on a routed netlist, started from unknown register values."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
CELLS = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/verilog/stdcell"

# Unit checkers bind to modules that the flat netlist no longer has
DROPPED = {"dv/tb/tb_binds.sv"}
FAULTS = "dv/tb/tb_faults.sv"
KNOWN_CHECKER = "dv/checkers/tad_top_known_checker.sv"
SIMULATOR = "poppy sim --stop-after-errors 20 -nospecify"


def list_words(path):
    words = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("#"):
            words.append(line)
    return words


def write_file_list(args, work):
    # Include folders and RAM macro models from the build's list, cells in place of the RTL
    words = []
    for word in list_words(ROOT / f"rtl/tad_{args.build}.f"):
        if word.startswith("+incdir+"):
            words.append(word)
        elif "/macros/" in word:
            words.append(str(ROOT / word))
    words += [str(path) for path in sorted(CELLS.glob("*RVT*.v"))]
    words += [str(CELLS / "empty.v"), str(Path(args.netlist).resolve())]

    # Fault sites and their triggers name RTL hierarchy, so the copy leaves them undefined and a
    # test that forces one fails with the site's name.
    faults = work / "tb_faults.sv"
    text = (ROOT / FAULTS).read_text()
    faults.write_text(re.sub(r"(?m)^`define TAD_(SITE|TRIG)_\w+ .*$", "", text))
    # The upset sites name RTL hierarchy too, so the campaign's table is
    # replaced by one that knows no site.
    (work / "tad_upset_campaign.svh").write_text(
        "  task automatic tad_upset_flip(input int site, input int unsigned bit_index,\n"
        "                               output bit known, output string name);\n"
        "    known = 0;\n"
        "    name = \"\";\n"
        "  endtask\n")
    words += ["+define+TAD_UPSET_CAMPAIGN", f"+incdir+{work}"]
    for word in list_words(ROOT / "dv/tb/tb.f"):
        if word in DROPPED:
            continue
        if word.startswith("+incdir+"):
            words.append("+incdir+" + str(ROOT / word[len("+incdir+"):]))
        else:
            words.append(str(faults) if word == FAULTS else str(ROOT / word))
    words.append(str(ROOT / KNOWN_CHECKER))

    # The runner names the list by build, so it adds no RTL list of its own
    (work / f"gls_{args.build}.f").write_text("\n".join(words) + "\n")


def run_test(args, work, test):
    sim = f"{SIMULATOR} -f {work}/gls_{{build}}.f --top tb_top --seed {args.seed}"
    env = dict(os.environ, TAD_SIM=sim)
    env.pop("TAD_SIM_RANDOM", None)
    done = subprocess.run([sys.executable, str(ROOT / "dv/run_test.py"), test, "--build", args.build,
                           "--out", str(work / "top"), "--timeout", str(args.timeout)],
                          cwd=ROOT, env=env, capture_output=True, text=True)
    print(done.stdout, end="")
    log = work / "top" / args.build / test / "sim.log"
    checked = re.findall(r"tad_top_known_checker: (\d+) cycles checked",
                         log.read_text(errors="replace") if log.exists() else "")
    if not checked or int(checked[-1]) == 0:
        print(f"FAIL {test} ({args.build}): no cycle of the known-output check, log {log}")
        return False
    print(f"known outputs {test} ({args.build}): {checked[-1]} cycles after reset")
    return done.returncode == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="routed netlist of tad_top")
    parser.add_argument("tests", nargs="+")
    parser.add_argument("--build", default="small", choices=("large", "small"))
    parser.add_argument("--out", default=str(ROOT / "build/gls"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per test")
    args = parser.parse_args()
    if not Path(args.netlist).is_file():
        sys.exit(f"no netlist at {args.netlist}")
    work = Path(args.out).resolve()
    work.mkdir(parents=True, exist_ok=True)
    write_file_list(args, work)
    results = [run_test(args, work, test) for test in args.tests]
    if not all(results):
        sys.exit(1)


if __name__ == "__main__":
    main()
