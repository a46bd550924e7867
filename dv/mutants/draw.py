#!/usr/bin/env python3
"""Draw the mutant lines once and write the table. Rows are deliberate test bugs."""
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
SEED = "tadcaster-mutants-1"
PER_CLASS = 15

# Fixed operator list, tried in order; the first that occurs on the line is applied once
OPERATORS = [
    (" == ", " != "), (" != ", " == "), (" && ", " || "), (" || ", " && "),
    (" >= ", " > "), (" > ", " >= "), (" < ", " <= "), (" + 1", " - 1"),
    (" + ", " - "), (" - ", " + "), (" & ", " | "), (" | ", " & "), (" ^ ", " | "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("~", ""), ("!", ""),
]

# Control logic: sequencing, arbitration, handshakes and counters
CONTROL = re.compile(r"tad_(cmd|csr|safe|dma_ctrl|dma_agen|spm_arb|spm_cwb|spm_scrub|opf_issue|opf_agen|ppu_wb|res_alarm)")

# The test that should catch a fault in each unit
TESTS = [
    ("tad_safe_cmd_flags", "top:desc_req_job_open_upset"), ("tad_safe_cmdq", "top:cmdq_c_base_fault"),
    ("tad_safe_lane_gen", "top:eltwise_lane_bus_fault"), ("tad_safe_lane_chk", "top:eltwise_lane_bus_fault"),
    ("tad_safe_array_valid", "top:stage_valid_fault"), ("tad_safe_skew", "top:skew_bsel_fault"),
    ("tad_res_bhalf", "top:skew_bsel_fault"), ("tad_safe_acc", "top:addr_fault_acc_wr_en"),
    ("tad_res_requant", "top:gemm_groups"), ("tad_safe_row_parity", "top:ppu_row_addr_fault"),
    ("tad_spm_scrub", "unit-scrub-large"), ("tad_spm", "unit-spm-large"), ("tad_secded72", "unit-spm-large"), ("tad_ram_sp", "unit-spm-large"),
    ("tad_dma", "unit-dma-large"), ("tad_fifo", "unit-dma-large"),
    ("tad_opf", "unit-opf-large"),
    ("tad_mac", "unit-mac-large"), ("tad_res_stage", "unit-mac-large"), ("tad_res_chk", "unit-mac-large"),
    ("tad_array", "unit-mac-large"), ("tad_res_gen", "unit-mac-large"),
    ("tad_res_fp", "unit-mac-large"), ("tad_res_selftest", "top:selftest"),
    ("tad_safe_lock_issue", "top:addr_fault_issue"), ("tad_safe_lock_agen", "top:addr_fault_a"),
    ("tad_safe_lock_pix", "top:addr_fault_pix"), ("tad_safe_lock_wb", "top:addr_fault_wb"),
    ("tad_safe_lock_bload", "top:addr_fault_b"), ("tad_safe_lock", "top:lockstep_mismatch"), ("tad_safe_delay", "top:lockstep_mismatch"),
    ("tad_safe_fold", "top:lockstep_mismatch"), ("tad_safe_burst", "top:fatal_burst_drain"),
    ("tad_csr", "top:desc_checks"), ("tad_safe", "top:ecc_ue_midjob"), ("tad_res_alarm", "top:ecc_ue_midjob"),
    ("tad_cmd", "top:gemm_dram_bp"), ("tad_acc", "top:gemm_groups"), ("tad_secded39", "top:ecc_ce_corrected"),
    ("tad_ppu_fp", "top:gemm_fp_random"), ("tad_ppu_elem", "top:eltwise"),
    ("tad_ppu_weight", "top:dwconv"), ("tad_ppu", "top:gemm_groups"), ("tad_ram_1r1w", "top:gemm_groups"),
]

SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|module|endmodule|`|\.\w+\s*\(|integer|genvar)")


def test_for(name):
    for prefix, test in TESTS:
        if name.startswith(prefix):
            return test
    return None


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("tad_*.v")):
        if path.name == "tad_top.v" or test_for(path.stem) is None:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            for old, new in OPERATORS:
                if old in code:
                    rows.append((path.stem, number, text, old, new))
                    break
    return rows


def shuf(lines, count, seed=SEED):
    source = (seed * 4096).encode()
    Path("/tmp/tad_mutant_seed").write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/tad_mutant_seed"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def add_rows(control_count, data_count, seed):
    """Adds rows for rows that left the table, drawn from lines not yet in it."""
    text = TABLE.read_text()
    rows = [line.split("\t") for line in text.splitlines() if line and not line.startswith("#")]
    taken = {f"{Path(r[2]).stem}:{r[3]}" for r in rows}
    last = max(int(r[0][1:]) for r in rows)
    keys = {f"{r[0]}:{r[1]}": r for r in candidates() if f"{r[0]}:{r[1]}" not in taken}
    control = [k for k, r in keys.items() if CONTROL.match(r[0])]
    data = [k for k, r in keys.items() if not CONTROL.match(r[0])]
    picked = [(k, "control") for k in shuf(control, control_count, seed)]
    picked += [(k, "data") for k in shuf(data, data_count, seed)]
    with TABLE.open("a") as table:
        for index, (key, kind) in enumerate(picked, last + 1):
            unit, number, line, old, new = keys[key]
            mutated = line.replace(old, new, 1)
            table.write(f"m{index:02d}\t{kind}\trtl/{unit}.v\t{number}\t{line.strip()}\t{mutated.strip()}\t{test_for(unit)}\n")
    print(f"{len(picked)} rows added")


def add_unit_rows(units, per_unit, seed):
    """Adds per_unit rows from each named unit, drawn from lines not yet in the table."""
    text = TABLE.read_text()
    rows = [line.split("\t") for line in text.splitlines() if line and not line.startswith("#")]
    taken = {f"{Path(r[2]).stem}:{r[3]}" for r in rows}
    last = max(int(r[0][1:]) for r in rows)
    lines = candidates()
    picked = []
    for unit in units:
        keys = {f"{r[0]}:{r[1]}": r for r in lines if r[0] == unit and f"{r[0]}:{r[1]}" not in taken}
        if len(keys) < per_unit:
            sys.exit(f"{unit}: {len(keys)} candidate lines, fewer than {per_unit}")
        picked += [keys[key] for key in shuf(list(keys), per_unit, seed)]
    with TABLE.open("a") as table:
        for index, (unit, number, line, old, new) in enumerate(picked, last + 1):
            kind = "control" if CONTROL.match(unit) else "data"
            mutated = line.replace(old, new, 1)
            table.write(f"m{index:02d}\t{kind}\trtl/{unit}.v\t{number}\t{line.strip()}\t{mutated.strip()}\t{test_for(unit)}\n")
    print(f"{len(picked)} rows added from {len(units)} units")


def changed_lines(rev):
    """Lines of rtl/ that are new or changed since rev, as unit:number keys."""
    diff = subprocess.run(["git", "diff", "-U0", rev, "--", "rtl/"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    keys, unit = set(), None
    for line in diff.splitlines():
        name = re.match(r"^\+\+\+ b/rtl/(tad_\w+)\.v$", line)
        if name:
            unit = name.group(1)
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and unit:
            start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            keys |= {f"{unit}:{n}" for n in range(start, start + count)}
    # A line whose text was already somewhere in rtl/ at rev has only moved
    files = subprocess.run(["git", "ls-tree", "-r", "--name-only", rev, "rtl/"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    old = set()
    for name in files:
        if name.endswith(".v"):
            text = subprocess.run(["git", "show", f"{rev}:{name}"], cwd=ROOT, capture_output=True,
                                  text=True, check=True).stdout
            old |= {line.strip() for line in text.splitlines()}
    moved = set()
    for key in keys:
        unit, number = key.split(":")
        lines = (ROOT / "rtl" / f"{unit}.v").read_text().splitlines()
        if lines[int(number) - 1].strip() in old:
            moved.add(key)
    return keys - moved


def add_changed_rows(rev, control_count, data_count, seed):
    """Adds rows drawn only from lines that are new or changed since rev."""
    text = TABLE.read_text()
    rows = [line.split("\t") for line in text.splitlines() if line and not line.startswith("#")]
    taken = {f"{Path(r[2]).stem}:{r[3]}" for r in rows}
    last = max(int(r[0][1:]) for r in rows)
    changed = changed_lines(rev)
    keys = {f"{r[0]}:{r[1]}": r for r in candidates()
            if f"{r[0]}:{r[1]}" in changed and f"{r[0]}:{r[1]}" not in taken}
    control = [k for k, r in keys.items() if CONTROL.match(r[0])]
    data = [k for k, r in keys.items() if not CONTROL.match(r[0])]
    if len(control) < control_count or len(data) < data_count:
        sys.exit(f"{len(control)} control and {len(data)} data lines changed, fewer than asked")
    picked = [(k, "control") for k in shuf(control, control_count, seed)]
    picked += [(k, "data") for k in shuf(data, data_count, seed)]
    with TABLE.open("a") as table:
        for index, (key, kind) in enumerate(picked, last + 1):
            unit, number, line, old, new = keys[key]
            mutated = line.replace(old, new, 1)
            table.write(f"m{index:02d}\t{kind}\trtl/{unit}.v\t{number}\t{line.strip()}\t{mutated.strip()}\t{test_for(unit)}\n")
    print(f"{len(picked)} rows added from {len(control)} control and {len(data)} data lines changed since {rev}")


def follow_rows():
    """Moves each row whose line moved to the one line that holds its old text."""
    lines = TABLE.read_text().splitlines(keepends=True)
    gone = 0
    for index, line in enumerate(lines):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        source = (ROOT / fields[2]).read_text().splitlines() if (ROOT / fields[2]).exists() else []
        number = int(fields[3])
        if number <= len(source) and source[number - 1].strip() == fields[4]:
            continue
        found = [n for n, text in enumerate(source, 1) if text.strip() == fields[4]]
        if len(found) == 1:
            print(f"{fields[0]}: {fields[2]} line {number} moved to {found[0]}")
            fields[3] = str(found[0])
            lines[index] = "\t".join(fields) + "\n"
        else:
            gone += 1
            # No match means the line is gone. Several matches are left to a person to pick.
            print(f"{fields[0]}: {fields[2]} holds the old text {len(found)} times, edit the row by hand")
    TABLE.write_text("".join(lines))
    sys.exit(1 if gone else 0)


def main():
    # draw.py --add CONTROL DATA SEED: rows for those that left the table
    if len(sys.argv) == 5 and sys.argv[1] == "--add":
        add_rows(int(sys.argv[2]), int(sys.argv[3]), sys.argv[4])
        return

    # draw.py --follow: rows whose lines moved
    if len(sys.argv) == 2 and sys.argv[1] == "--follow":
        follow_rows()

    # draw.py --changed REV CONTROL DATA SEED: rows from lines new or changed since REV
    if len(sys.argv) == 6 and sys.argv[1] == "--changed":
        add_changed_rows(sys.argv[2], int(sys.argv[3]), int(sys.argv[4]), sys.argv[5])
        return

    # draw.py --units U1,U2,... --per-unit N SEED: rows from units that joined later
    if len(sys.argv) == 6 and sys.argv[1] == "--units" and sys.argv[3] == "--per-unit":
        add_unit_rows(sys.argv[2].split(","), int(sys.argv[4]), sys.argv[5])
        return
    if TABLE.exists():
        sys.exit("mutants.tsv exists: the draw is done once, later draws only add rows")
    rows = candidates()
    keys = {f"{r[0]}:{r[1]}": r for r in rows}
    control = [k for k, r in keys.items() if CONTROL.match(r[0])]
    data = [k for k, r in keys.items() if not CONTROL.match(r[0])]
    picked = [(k, "control") for k in shuf(control, PER_CLASS)] + [(k, "data") for k in shuf(data, PER_CLASS)]
    with TABLE.open("w") as table:
        table.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        table.write("# id\tclass\tfile\tline\told text\tnew text\ttest\n")
        for index, (key, kind) in enumerate(picked, 1):
            unit, number, text, old, new = keys[key]
            mutated = text.replace(old, new, 1)
            table.write(f"m{index:02d}\t{kind}\trtl/{unit}.v\t{number}\t{text.strip()}\t{mutated.strip()}\t{test_for(unit)}\n")
    print(f"{len(picked)} rows from {len(control)} control and {len(data)} data lines")


if __name__ == "__main__":
    main()
