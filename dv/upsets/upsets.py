#!/usr/bin/env python3
"""Random single-upset campaign on the small build.

Lists the registers of tad_cmd, tad_opf, tad_array, tad_acc, tad_ppu and the
scratchpad scrub from the design, builds the testbench once with a table that
flips any bit of them, and runs one upset per run in a short job of each type
with the scrub running, sorting every run as masked, detected, silent, hung or
one of the other outcomes.
"""

import argparse
import collections
import concurrent.futures
import json
import math
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, CASES)
sys.dont_write_bytecode = True

import tad_model as tm  # noqa: E402
import upset_common  # noqa: E402

UNITS = ["u_cmd", "u_opf", "u_array", "u_acc", "u_ppu", "u_spm.u_scrub"]
JOBS = list(upset_common.JOBS)
SITE_TABLE = os.path.join(ROOT, "dv", "tb", "tb_upset_sites.svh")

FF_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
            "$sdffce", "$dffsr", "$dffsre", "$ff"}

# In the array only the control that runs beside the data is a candidate:
# valids, selects and the format. Its data words carry residues.
ARRAY_CONTROL = re.compile(r"(valid|_vld|sel|fmt|format)", re.I)

# A data word is left out when its own scope, or the u_res instance below
# it, holds a residue or check register named after it: the word's name
# with _res, _chk, _ecc or _par before its stage suffix (seed_s1 beside
# seed_res_s1), the same with the residue module's prefix and the last two
# parts of the name alike (tad_res_elem_seed_res_s1 for tad_ppu_elem_seed_s1),
# or one of a numbered family (bbuf_word0 beside bbuf_res0). SECDED code
# words (named _code, a whole number of 39- or 72-bit words wide) are left
# out too.

CATEGORIES = ["masked", "detected", "silent", "hung", "alarm with success",
              "error without alarm", "wrong next job", "checker assertion"]


def yosys_script(out):
    files = os.path.join(out, "design.f")
    with open(os.path.join(ROOT, "rtl", "tad_small.f")) as listing, open(files, "w") as design:
        for line in listing:
            line = line.strip()
            if line and not line.startswith("+"):
                design.write(os.path.join(ROOT, line) + "\n")
    script = os.path.join(out, "registers.ys")
    with open(script, "w") as text:
        text.write("read_slang -I %s -I %s --top tad_top -F %s\n"
                   % (os.path.join(ROOT, "rtl", "include"),
                      os.path.join(ROOT, "rtl", "include", "small"), files))
        text.write("hierarchy -top tad_top\nproc\nopt_clean\nmemory_collect\n")
        text.write("select -set keep t:$*ff t:$*ffe t:$dffsr t:$dffsre t:$mem_v2\n")
        text.write("delete t:* @keep %%d\nwrite_json %s\n" % os.path.join(out, "registers.json"))
    return script


def read_registers(path):
    """Registers as name, bit offsets and source file. A flip-flop cell is
    named after the variable its process drives: the whole variable, one
    element of an unpacked array (NAME[i]) or a part of a vector
    (NAME[hi:lo]). A clocked register array that stays a memory is listed
    by element."""
    with open(path) as handle:
        design = json.load(handle)
    module = design["modules"]["tad_top"]
    netnames = module["netnames"]

    def number(value):
        return int(value, 2) if isinstance(value, str) else value

    registers = {}
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        source = cell.get("attributes", {}).get("src", "").split(":")[0]
        if kind == "$mem_v2":
            params = cell["parameters"]
            if number(params["WR_PORTS"]) == 0 or "0" in str(params["WR_CLK_ENABLE"]):
                continue
            memid = params["MEMID"].lstrip("\\")
            offset, size = number(params["OFFSET"]), number(params["SIZE"])
            for entry in range(offset, offset + size):
                registers["%s[%d]" % (memid, entry)] = [source, set(range(number(params["WIDTH"])))]
            continue
        if kind not in FF_TYPES:
            continue
        if not cell_name.startswith("$driver$"):
            raise SystemExit("upsets: flip-flop %s is not named after its variable" % cell_name)
        driven = cell_name[len("$driver$"):]
        match = re.match(r"^(.*)\[(\d+)(?::(\d+))?\]$", driven)
        if driven in netnames:
            name, positions = driven, netnames[driven]["bits"]
        elif match and match.group(1) in netnames:
            name, positions = match.group(1), netnames[match.group(1)]["bits"]
            if match.group(3) is None:
                name = driven
        else:
            raise SystemExit("upsets: no variable %s for its flip-flop" % driven)
        where = {signal: index for index, signal in enumerate(positions)}
        found = [where[signal] for signal in cell["connections"]["Q"] if signal in where]
        if not found:
            raise SystemExit("upsets: flip-flop %s drives no bit of %s" % (cell_name, name))
        entry = registers.setdefault(name, [source, set()])
        entry[1].update(found)

    result = []
    for name, (source, bits) in sorted(registers.items()):
        if re.search(r"\[\d+\]$", name):
            # an element of an array: offsets within the element
            low = min(bits)
            bits = {bit - low for bit in bits}
        result.append({"name": name, "bits": sorted(bits), "source": os.path.basename(source)})
    return result


def unit_of(name):
    """The campaign unit that holds a register, or its top instance."""
    for unit in UNITS:
        if name.startswith(unit + "."):
            return unit
    return name.split(".")[0]


def scope_and_leaf(name):
    base = re.sub(r"\[\d+\]$", "", name)
    if "." in base:
        scope, leaf = base.rsplit(".", 1)
    else:
        scope, leaf = "", base
    return scope, leaf


def split_stage(leaf):
    match = re.match(r"^(.*?)(_s\d+)?$", leaf)
    return match.group(1), match.group(2) or ""


def companion_of(base, stage, other):
    """Whether the register other (a leaf name) is a residue or check word
    of the data word with base name base and stage suffix stage."""
    other_base, other_stage = split_stage(other)
    match = re.match(r"^(.*)_(res|chk|ecc|par|parity)(\d*)$", other_base)
    if not match or other_stage != stage:
        return False
    core, digits = match.group(1), match.group(3)
    if digits:
        # a numbered family, such as bbuf_word0 beside bbuf_res0
        return re.sub(r"_word$", "", base[:len(base) - len(digits)]) == core \
            and base.endswith(digits)
    if core == base:
        return True
    # the residue module's own prefix, as tad_res_elem_seed_res for tad_ppu_elem_seed
    ours, theirs = base.split("_"), core.split("_")
    common = 0
    while common < min(len(ours), len(theirs)) and ours[-1 - common] == theirs[-1 - common]:
        common += 1
    return common >= 2


def exclusion(register, by_scope):
    """The reason a register is left out, or None."""
    name, source = register["name"], register["source"]
    if not any(name.startswith(unit + ".") for unit in UNITS):
        return "outside the units"
    if source.startswith(("tad_ram_", "fakeram", "fakeregfile")):
        return "RAM"
    scope, leaf = scope_and_leaf(name)
    base, stage = split_stage(leaf)
    width = len(register["bits"])
    if base.endswith("_code") and (width % 39 == 0 or width % 72 == 0):
        return "SECDED code word"
    if not re.search(r"_(res|chk|ecc|par|parity)\d*$", base):
        for where in (scope, scope + ".u_res"):
            for other in by_scope.get(where, ()):
                if other != leaf and companion_of(base, stage, other):
                    return "data word with %s" % other
    if name.startswith("u_array.") and not ARRAY_CONTROL.search(leaf):
        return "array data word"
    return None


def list_sites(out, yosys, run_yosys=True):
    script = yosys_script(out)
    log = os.path.join(out, "registers.log")
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    if run_yosys:
        result = subprocess.run([yosys, "-q", "-l", log, script], env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
        if result.returncode:
            print(result.stdout[-3000:])
            raise SystemExit("upsets: yosys failed, log %s" % log)
    registers = read_registers(os.path.join(out, "registers.json"))
    by_scope = collections.defaultdict(set)
    for register in registers:
        scope, leaf = scope_and_leaf(register["name"])
        by_scope[scope].add(leaf)
    sites, left_out = [], collections.Counter()
    with open(os.path.join(out, "registers.txt"), "w") as text:
        for register in registers:
            reason = exclusion(register, by_scope)
            text.write("%-80s %4d  %s\n" % (register["name"], len(register["bits"]),
                                            reason or "candidate"))
            if reason:
                left_out[(unit_of(register["name"]), reason)] += len(register["bits"])
            else:
                sites.append(register)
    with open(os.path.join(out, "sites.json"), "w") as handle:
        json.dump(sites, handle, indent=0)
    print("upsets: registers listed by yosys in %.0f s" % (time.time() - start))
    for unit in UNITS:
        count = sum(len(s["bits"]) for s in sites if s["name"].startswith(unit + "."))
        registers_count = sum(1 for s in sites if s["name"].startswith(unit + "."))
        print("upsets: %-8s %6d candidate bits in %d registers" % (unit, count, registers_count))
    for (unit, reason), count in sorted(left_out.items()):
        if unit in UNITS:
            print("upsets: %-8s %6d bits left out (%s)" % (unit, count, reason))
    return sites


def reference(name):
    """Hierarchical reference of a register, from its flattened name."""
    return "tb_top.dut." + name


def write_table(path, names, header):
    with open(path, "w") as text:
        text.write(header)
        text.write("  task automatic tad_upset_flip(input int site, input int unsigned bit_index,\n"
                   "                               output bit known, output string name);\n"
                   "    known = 1;\n    case (site)\n")
        for index, name in enumerate(names):
            path_name = reference(name)
            text.write('      %d: begin name = "%s"; %s = %s ^ (1024\'d1 << bit_index); end\n'
                       % (index, name, path_name, path_name))
        text.write("      default: begin\n        known = 0;\n        name = \"\";\n      end\n"
                   "    endcase\n  endtask\n")


def reproducer_sites():
    """The sites named by the reproducer cases, in name order."""
    names = set()
    for entry in sorted(os.listdir(CASES)):
        if entry.startswith("upset_") and entry.endswith(".py") and entry != "upset_common.py":
            with open(os.path.join(CASES, entry)) as case:
                match = re.search(r'^SITE = "([^"]+)"', case.read(), re.M)
            if match:
                names.add(match.group(1))
    return sorted(names)


def build_model(out, sites, verilate, jobs):
    """Builds the testbench with the site table. A site whose write the
    compiler refuses (an element that is itself an array, say) is left out
    and reported, and the table is built again without it."""
    table = os.path.join(out, "tad_upset_campaign.svh")
    header = "  // Written by dv/upsets/upsets.py from the registers of the design\n"
    obj = os.path.join(out, "obj")
    command = shlex.split(verilate) + [
        "--binary", "--timing", "--assert", "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint",
        "-Wno-style", "-Wno-TICKCOUNT", "+define+TAD_UPSET_CAMPAIGN", "+incdir+" + out,
        "--top-module", "tb_top", "-Mdir", obj, "-f", "rtl/tad_small.f", "-f", "dv/tb/tb.f",
        "-j", str(jobs), "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"]
    start = time.time()
    refused = []
    for attempt in range(2):
        write_table(table, [s["name"] for s in sites], header)
        shutil.rmtree(obj, ignore_errors=True)
        log_path = os.path.join(out, "build.log")
        with open(log_path, "w") as log:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        with open(log_path) as log:
            errors = re.findall(r"%%Error[^:]*: %s:(\d+):\d+: (.*)" % re.escape(table), log.read())
        if not errors or attempt:
            break
        header_lines = header.count("\n") + 5
        bad = {int(line) - header_lines for line, _ in errors}
        refused = [(sites[index]["name"], message) for index, message in
                   {int(line) - header_lines: message for line, message in errors}.items()]
        sites = [site for index, site in enumerate(sites) if index not in bad]
    binary = os.path.join(obj, "Vtb_top")
    if result.returncode or not os.path.exists(binary):
        raise SystemExit("upsets: the testbench did not build, log %s" % log_path)
    with open(os.path.join(out, "sites.json"), "w") as handle:
        json.dump(sites, handle, indent=0)
    for name, message in sorted(refused):
        print("upsets: %s left out, the compiler refuses its write (%s)" % (name, message))
    print("upsets: testbench built in %.0f s" % (time.time() - start))
    return binary, sites, refused


def make_case(job, outdir, site=None, bit=0, delay=0, limit=0):
    t = tm.Test("upset_" + job, "small", upset_common.SEED)
    upset_common.build(t, job, site, bit, delay, limit)
    t.write(outdir)


def patch_actions(source, target, site, bit, delay, limit):
    """The case's actions with the upset and the watchdog of this run."""
    with open(source) as text:
        lines = text.read().splitlines()
    for number, line in enumerate(lines):
        code, first = int(line[0:8], 16), int(line[8:16], 16)
        if code == tm.ACTIONS["NOTE"] and first == upset_common.NOTE_SITE:
            lines[number] = "%08x%08x%08x%08x%08x" % (code, first, site, bit, delay)
        elif code == tm.ACTIONS["NOTE"] and first == upset_common.NOTE_ARM:
            lines[number] = "%08x%08x%08x%08x%08x" % (code, first, 1, limit, 0)
    with open(target, "w") as text:
        text.write("\n".join(lines) + "\n")


def simulate(binary, casedir, name, timeout):
    command = [binary, "+TEST=%s" % name, "+CASEDIR=%s" % casedir,
               "+verilator+error+limit+100000"]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace",
                                timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        output += "\nwall timeout after %d s\n" % timeout
        code = None
    with open(os.path.join(casedir, "sim.log"), "w") as log:
        log.write(" ".join(command) + "\n" + output)
    return output, code, time.time() - start


def scrub_rows(output):
    """Rows the scrub read from the doorbell to the decision, from the
    SCRUB_ROW and SCRUB_SWEEPS reads on either side, or None."""
    before = re.search(r"^UPSET scrub at the doorbell row (\d+) sweeps (\d+)", output, re.M)
    after = re.search(r"^UPSET scrub at the decision row (\d+) sweeps (\d+)", output, re.M)
    if not (before and after):
        return None
    rows = tm.BUILDS["small"]["spm_bytes"] // 32
    return (int(after.group(2)) - int(before.group(2))) * rows \
        + int(after.group(1)) - int(before.group(1))


def classify(output, code, name):
    """(category, detail), or (None, reason) for a run that can't be sorted."""
    if re.search(r"^ERROR: watchdog", output, re.M):
        return "hung", "cycle watchdog"
    if code is None:
        return None, "wall timeout"
    flip = re.search(r"^UPSET flip (\S+) bit (\d+) at cycle (\d+)", output, re.M)
    outcome = re.search(r"^UPSET outcome status (\w+) alarm (\w+) last_cause (\w+) err_info (\w+) "
                        r"ring_head (\w+) last_job (\w+) pins (\d)(\d) wrong_bytes (\d+) "
                        r"recovery\s+(\w+)", output, re.M)
    if not flip:
        return None, "no flip"
    if not outcome:
        return None, "no outcome"
    if re.search(r"^ERROR: upset site", output, re.M):
        return None, "site not in the table"
    status, alarm, cause = (int(outcome.group(i), 16) for i in (1, 2, 3))
    wrong = int(outcome.group(9))
    recovery = outcome.group(10)
    passed = re.search(r"^PASS %s: (\d+) checks$" % re.escape(name), output, re.M) is not None
    asserted = [line for line in output.splitlines()
                if re.search(r"Assertion failed|%Error.*checker", line)]
    failed_job = (cause & 0x1F) != 0 or status & tm.ST_HALTED
    alarmed = alarm & (tm.ALM_UE | 0x7E00) or outcome.group(8) == "1"
    detail = "status %04x alarm %04x cause %s wrong %d recovery %s scrub rows %s" % (
        status, alarm, tm.CAUSES[cause & 0x1F] if (cause & 0x1F) < len(tm.CAUSES) else cause,
        wrong, recovery, scrub_rows(output))
    if not failed_job and not alarmed:
        category = "masked" if wrong == 0 else "silent"
    elif not failed_job:
        category = "alarm with success"
    elif alarmed:
        category = "detected"
    else:
        category = "error without alarm"
    if category in ("masked", "detected", "error without alarm") and not passed:
        category = "wrong next job"
    if category in ("masked", "detected") and asserted:
        category = "checker assertion"
        detail += "; " + asserted[0].strip()[:160]
    return category, detail


def calibrate(binary, out, timeout):
    windows = {}
    for job in JOBS:
        casedir = os.path.join(out, "cases", job)
        make_case(job, casedir)
        output, code, seconds = simulate(binary, casedir, "upset_" + job, timeout)
        window = re.search(r"^UPSET irq at cycle (\d+), (\d+) after the doorbell", output, re.M)
        total = re.search(r"^UPSET end: decided 1, output wrong bytes 0, cycle (\d+)", output, re.M)
        passed = re.search(r"^PASS upset_%s: " % job, output, re.M)
        rows = scrub_rows(output)
        if not (window and total and passed and code == 0):
            raise SystemExit("upsets: the %s job without an upset fails, log %s"
                             % (job, os.path.join(casedir, "sim.log")))
        if not rows or rows < 0:
            raise SystemExit("upsets: the scrub did not run in the %s job, log %s"
                             % (job, os.path.join(casedir, "sim.log")))
        windows[job] = (int(window.group(2)), int(total.group(1)))
        print("upsets: %-14s %5d cycles from doorbell to interrupt, %6d in all, %5d rows "
              "scrubbed to the decision, %.1f s"
              % (job, windows[job][0], windows[job][1], rows, seconds))
    return windows


def draw_runs(sites, windows, count, seed, only=None):
    """Runs go round the units, and the jobs are shifted by one after every
    common multiple of the two counts, so each job and unit pair comes up
    equally often. The bit is drawn among the unit's candidate bits and the
    cycle within the job."""
    rng = np.random.default_rng(seed)
    by_unit = {unit: [(index, bit) for index, s in enumerate(sites)
                      if s["name"].startswith(unit + ".")
                      and (only is None or re.search(only, s["name"])) for bit in s["bits"]]
               for unit in UNITS}
    units = [unit for unit in UNITS if by_unit[unit]]
    if not units:
        raise SystemExit("upsets: no candidate bit matches %s" % only)
    runs = []
    for number in range(count):
        job = JOBS[(number + number // math.lcm(len(JOBS), len(units))) % len(JOBS)]
        unit = units[number % len(units)]
        index, bit = by_unit[unit][int(rng.integers(len(by_unit[unit])))]
        delay = int(rng.integers(windows[job][0]))
        runs.append({"run": number, "job": job, "unit": unit, "site": index,
                     "name": sites[index]["name"], "bit": bit, "delay": delay})
    return runs


def run_campaign(binary, out, sites, windows, runs, jobs, timeout):
    def one(run):
        job = run["job"]
        casedir = os.path.join(out, "runs", "%04d" % run["run"])
        os.makedirs(casedir, exist_ok=True)
        for name in ("dram.hex", "expect.hex"):
            target = os.path.join(casedir, name)
            if not os.path.exists(target):
                os.symlink(os.path.join(out, "cases", job, name), target)
        limit = 3 * windows[job][1] + 20000
        patch_actions(os.path.join(out, "cases", job, "actions.hex"),
                      os.path.join(casedir, "actions.hex"), run["site"], run["bit"], run["delay"],
                      limit)
        output, code, seconds = simulate(binary, casedir, "upset_%04d" % run["run"], timeout)
        category, detail = classify(output, code, "upset_%04d" % run["run"])
        flip = re.search(r"^UPSET flip \S+ bit \d+ at cycle (\d+)", output, re.M)
        return dict(run, category=category, detail=detail, seconds=seconds,
                    cycle=int(flip.group(1)) if flip else None,
                    log=os.path.join(casedir, "sim.log"))

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for result in pool.map(one, runs):
            results.append(result)
            print("upsets: run %04d %-14s %-8s %-60s bit %3d +%-5d %s" % (
                result["run"], result["job"], result["unit"], result["name"][:60], result["bit"],
                result["delay"], result["category"] or "UNCLASSIFIED: " + result["detail"]),
                flush=True)
    return results


def summary(out, results, seed, seconds, sites, rechecked=None, only=None):
    counts = collections.Counter(r["category"] for r in results)
    if rechecked is None:
        lines = ["Upset campaign on the small build, seed %d, %d runs in %.0f s" % (
            seed, len(results), seconds), ""]
    else:
        lines = ["Upset campaign on the small build, seed %d, %d runs, of which %d were run "
                 "again by --recheck in %.0f s" % (seed, len(results), rechecked, seconds), ""]
    if only:
        lines += ["Drawn only among the registers that match %s" % only, ""]
    lines.append("Candidate bits: " + ", ".join(
        "%s %d" % (unit, sum(len(s["bits"]) for s in sites if s["name"].startswith(unit + ".")))
        for unit in UNITS))
    lines.append("")
    lines.append("%-22s %5d" % ("runs", len(results)))
    for category in CATEGORIES + ["unclassified"]:
        key = None if category == "unclassified" else category
        lines.append("%-22s %5d" % (category, counts.get(key, 0)))
    for field, names in (("unit", UNITS), ("job", JOBS)):
        lines.append("")
        lines.append("%-14s " % field + " ".join("%9s" % c.split()[0][:9] for c in CATEGORIES))
        for name in names:
            row = collections.Counter(r["category"] for r in results if r[field] == name)
            lines.append("%-14s " % name + " ".join("%9d" % row.get(c, 0) for c in CATEGORIES))
    lines.append("")
    lines.append("Runs that are neither masked nor detected:")
    for r in results:
        if r["category"] not in ("masked", "detected"):
            lines.append("  run %04d %-20s %-14s %s bit %d, flipped at cycle %s (delay %d): %s"
                         % (r["run"], r["category"] or "unclassified", r["job"], r["name"],
                            r["bit"], r["cycle"], r["delay"], r["detail"]))
    with open(os.path.join(out, "summary.txt"), "w") as text:
        text.write("\n".join(lines) + "\n")
    with open(os.path.join(out, "runs.json"), "w") as handle:
        json.dump(results, handle, indent=1)
    return counts


def write_reproducer(out, run_number, test):
    """A named test in dv/tests/cases with the job, site, bit and cycle of a run."""
    with open(os.path.join(out, "runs.json")) as handle:
        run = [r for r in json.load(handle) if r["run"] == run_number][0]
    path = os.path.join(CASES, test + ".py")
    with open(path, "w") as case:
        case.write("# Upset of %s bit %d, %d cycles after the doorbell\n"
                   "# of the %s job (upset campaign run %d: %s)\n"
                   % (run["name"], run["bit"], run["delay"], run["job"], run["run"],
                      run["category"]))
        case.write("import os\nimport sys\n\n"
                   "sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))\n"
                   "import upset_common  # noqa: E402\n\n"
                   "SEED = upset_common.SEED\n"
                   "SITE = \"%s\"\n\n\n"
                   "def build(t):\n"
                   "    upset_common.build(t, \"%s\", SITE, bit=%d, delay=%d, limit=%d)\n"
                   % (run["name"], run["job"], run["bit"], run["delay"], 60000))
    print("upsets: run %d written as %s" % (run_number, path))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "upsets"))
    parser.add_argument("--runs", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--verilate", default="verilator",
                        help="Verilator-style compile command of the testbench")
    parser.add_argument("--timeout", type=int, default=600, help="wall seconds per run")
    parser.add_argument("--reuse", action="store_true",
                        help="keep the site list and testbench of the last campaign in --out")
    parser.add_argument("--reproducer-sites", action="store_true",
                        help="write the testbench's table of the sites the reproducer cases name")
    parser.add_argument("--recheck", action="store_true",
                        help="run again, on cases made afresh, the runs of the last campaign in "
                             "--out that were neither masked nor detected")
    parser.add_argument("--only", metavar="REGEX",
                        help="draw only among the candidate registers whose name matches REGEX")
    parser.add_argument("--reproduce", nargs=2, action="append", metavar=("RUN", "TEST"),
                        help="write run RUN of the last campaign as the case TEST")
    args = parser.parse_args()

    if args.reproduce:
        for run, test in args.reproduce:
            write_reproducer(os.path.abspath(args.out), int(run), test)
        args.reproducer_sites = True
    if args.reproducer_sites:
        header = ("  // Written by dv/upsets/upsets.py --reproducer-sites from the SITE lines of\n"
                  "  // dv/tests/cases/upset_*.py\n")
        write_table(SITE_TABLE, reproducer_sites(), header)
        print("upsets: %d sites in %s" % (len(reproducer_sites()), SITE_TABLE))
        return 0

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    start = time.time()
    binary = os.path.join(out, "obj", "Vtb_top")
    if args.reuse and os.path.exists(os.path.join(out, "sites.json")) and os.path.exists(binary):
        with open(os.path.join(out, "sites.json")) as handle:
            sites = json.load(handle)
    else:
        sites = list_sites(out, args.yosys)
        binary, sites, refused = build_model(out, sites, args.verilate, args.jobs)
        with open(os.path.join(out, "refused.txt"), "w") as text:
            text.write("".join("%s: %s\n" % item for item in refused))
    if args.recheck:
        with open(os.path.join(out, "runs.json")) as handle:
            results = json.load(handle)
        windows = calibrate(binary, out, args.timeout)
        again = [r for r in results if r["category"] not in ("masked", "detected")]
        done = {r["run"]: r for r in run_campaign(binary, out, sites, windows, again, args.jobs,
                                                  args.timeout)}
        for r in again:
            print("upsets: run %04d was %s, now %s" % (r["run"], r["category"],
                                                       done[r["run"]]["category"]))
        results = [done.get(r["run"], r) for r in results]
        counts = summary(out, results, args.seed, time.time() - start, sites, len(again))
        return report(counts, results)
    if args.runs == 0:
        print("upsets: site list and testbench ready in %s" % out)
        return 0
    shutil.rmtree(os.path.join(out, "runs"), ignore_errors=True)
    windows = calibrate(binary, out, args.timeout)
    runs = draw_runs(sites, windows, args.runs, args.seed, args.only)
    campaign_start = time.time()
    results = run_campaign(binary, out, sites, windows, runs, args.jobs, args.timeout)
    counts = summary(out, results, args.seed, time.time() - start, sites, only=args.only)
    print("upsets: %d runs in %.0f s (%.0f s of runs), summary %s" % (
        len(results), time.time() - start, time.time() - campaign_start,
        os.path.join(out, "summary.txt")))
    return report(counts, results)


def report(counts, results):
    others = ", ".join("%s %d" % (c, counts[c]) for c in CATEGORIES[4:] if counts.get(c))
    print("upsets: masked %d, detected %d, silent %d, hung %d%s" % (
        counts.get("masked", 0), counts.get("detected", 0), counts.get("silent", 0),
        counts.get("hung", 0), ", " + others if others else ""))
    unclassified = [r for r in results if r["category"] is None]
    if unclassified:
        for r in unclassified:
            print("upsets: run %04d not classified: %s, log %s" % (r["run"], r["detail"], r["log"]))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
