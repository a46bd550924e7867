#!/usr/bin/env python3
"""Compare sw/tad_regs.h with the localparams of rtl/include."""

import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
INCLUDE = os.path.join(HERE, "..", "rtl", "include")

# Only the codes and the scrub constants of tad_defs.vh are visible to software
CODE_PREFIXES = ("TAD_FMT_", "TAD_OP_", "TAD_ACT_", "TAD_EW_", "TAD_ERR_", "TAD_SCRUB_")

# Registers whose other localparams are single-bit positions
BIT_PREFIXES = ("TAD_CTRL_", "TAD_STAT_", "TAD_IRQ_", "TAD_ERRI_", "TAD_ALM_", "TAD_INJ_",
                "TAD_SCRUB_", "TAD_BUILD_")

# Register fields that have no localparam, from the register tables of the
# interface specification
SPEC_VALUES = {
    "TAD_BUILD_CHANNELS_LSB": 0,
    "TAD_BUILD_CHANNELS_MASK": 0x000000FF,
    "TAD_BUILD_SPM_KIB_LSB": 8,
    "TAD_BUILD_SPM_KIB_MASK": 0x00FFFF00,
    "TAD_BUILD_STAGE_LAT_LSB": 24,
    "TAD_BUILD_STAGE_LAT_MASK": 0x0F000000,
    "TAD_RING_BASE_LO_MASK": 0xFFFFFF80,
    "TAD_RING_BASE_HI_MASK": 0x000000FF,
    "TAD_RING_INDEX_MASK": 0x0000FFFF,
    "TAD_LAST_JOB_INDEX_LSB": 0,
    "TAD_LAST_JOB_INDEX_MASK": 0x0000FFFF,
    "TAD_LAST_JOB_TAG_LSB": 16,
    "TAD_LAST_JOB_TAG_MASK": 0xFFFF0000,
    "TAD_LAST_CAUSE_MASK": 0x0000001F,
    "TAD_ERR_ADDR_HI_MASK": 0x000000FF,
    "TAD_ERR_DETAIL_MASK": 0x000000FF,
    "TAD_BUILD_LARGE": 0x18020020,
    "TAD_BUILD_SMALL": 0x18008010,
    "TAD_STAT_READY_MASK": 0x00000070,
    "TAD_SPM_ADDR_WORD_LSB": 3,
    "TAD_ACC_ADDR_ROW_LSB": 0,
    "TAD_ACC_ADDR_ROW_MASK": 0x000000FF,
    "TAD_ACC_ADDR_CHANNEL_LSB": 8,
    "TAD_ACC_ADDR_CHANNEL_MASK": 0x0000FF00,
    "TAD_ERR_DETAIL_ACC_STALE": 0x38,
    "TAD_PARAM_BYTES": 8,
    "TAD_PARAM_BIAS_OFFSET": 0,
    "TAD_PARAM_SCALE_OFFSET": 4,
    "TAD_PARAM_SHIFT_OFFSET": 6,
}

# Widths of descriptor fields whose localparam line gives no bit range
SPEC_WIDTHS = {
    "TAD_D_AADDR": 32, "TAD_D_BADDR": 32, "TAD_D_CADDR": 32,
    "TAD_D_KH": 4, "TAD_D_KW": 4, "TAD_D_SH": 4, "TAD_D_SW": 4,
    "TAD_D_DH": 4, "TAD_D_DW": 4, "TAD_D_PT": 4, "TAD_D_PL": 4,
    "TAD_D_APIX": 32, "TAD_D_ALINE": 32, "TAD_D_CPIX": 32, "TAD_D_CLINE": 32,
    "TAD_D_BSTG": 20, "TAD_D_BSLOT": 20, "TAD_D_CSTG": 20, "TAD_D_CSLOT": 20,
}

LINE = re.compile(r"^\s*localparam\s*(?:\[[^\]]*\])?\s*(\w+)\s*=\s*([^;]+);(.*)$")
RANGE = re.compile(r"\[(\d+):(\d+)\]")


def literal(text):
    """Value of a Verilog number, or None for an expression."""
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([dhb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"d": 10, "h": 16, "b": 2}[match.group(1)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def read_vh(name, keep):
    params = {}
    for line in open(os.path.join(INCLUDE, name)):
        match = LINE.match(line)
        if not match or not keep(match.group(1)):
            continue
        comment = match.group(3)
        bits = RANGE.search(comment) if "//" in comment else None
        params[match.group(1)] = {
            "text": match.group(2),
            "value": literal(match.group(2)),
            "range": (int(bits.group(1)), int(bits.group(2))) if bits else None,
            "file": name,
        }
    return params


def header_values(workdir):
    binary = os.path.join(workdir, "test_regs")
    subprocess.run(["gcc", "-O2", "-std=c99", "-Wall", "-Werror", "-I", HERE,
                    "-o", binary, os.path.join(HERE, "test_regs.c")], check=True)
    out = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in out.splitlines():
        name, value = line.rsplit(" ", 1)
        values[name] = int(value)
    return values


def field_mask(width, shift):
    return ((1 << width) - 1) << shift


def main():
    params = {}
    params.update(read_vh("tad_csr.vh", lambda n: True))
    params.update(read_vh("tad_desc.vh", lambda n: True))
    params.update(read_vh("tad_defs.vh", lambda n: n.startswith(CODE_PREFIXES)))

    with tempfile.TemporaryDirectory() as workdir:
        try:
            header = header_values(workdir)
        except (subprocess.CalledProcessError, OSError) as error:
            print(f"FAIL building or running test_regs: {error}")
            print("0 passed, 1 failed")
            return 1

    expected = {}
    problems = []

    # Every localparam, by name
    for name, param in params.items():
        if param["value"] is None:
            problems.append(f"{name}: cannot evaluate '{param['text']}'")
            continue
        expected[name] = param["value"]

    # Single-bit register fields and ranged register fields
    for name, param in params.items():
        if param["file"] != "tad_csr.vh" or param["value"] is None:
            continue
        if name.endswith("_LSB"):
            stem = name[:-4]
            if param["range"] is None:
                problems.append(f"{name}: no bit range to check its mask")
                continue
            high, low = param["range"]
            if low != param["value"]:
                problems.append(f"{name}: range [{high}:{low}] does not start at {param['value']}")
            expected[stem + "_MASK"] = field_mask(high - low + 1, low)
        elif name.startswith(BIT_PREFIXES) and not name.endswith("_BITS"):
            expected[name + "_MASK"] = 1 << param["value"]

    # Counter word offsets
    base = params["TAD_CSR_CNT_BASE"]["value"]
    for index in range(params["TAD_CNT_NUM"]["value"]):
        expected[f"TAD_CSR_CNT_LO({index})"] = base + 8 * index
        expected[f"TAD_CSR_CNT_HI({index})"] = base + 8 * index + 4

    # Descriptor fields: word, shift, mask and a set and get through the macros
    expected["sizeof(tad_desc_t)"] = params["TAD_DESC_BYTES"]["value"]
    expected["TAD_DESC_WORDS"] = params["TAD_DESC_BITS"]["value"] // 32
    for name, param in params.items():
        if param["file"] != "tad_desc.vh" or not name.startswith("TAD_D_"):
            continue
        if name.endswith("_BIT"):
            stem, width = name[:-4], 1
        elif name.endswith("_LSB"):
            stem = name[:-4]
            if param["range"] is not None:
                high, low = param["range"]
                width = high - low + 1
                if low != param["value"] % 32:
                    problems.append(f"{name}: range [{high}:{low}] is not at bit {param['value'] % 32}")
            elif stem in SPEC_WIDTHS:
                width = SPEC_WIDTHS[stem]
            else:
                problems.append(f"{name}: width unknown")
                continue
        else:
            problems.append(f"{name}: not a field position")
            continue
        word, shift = divmod(param["value"], 32)
        mask = field_mask(width, shift)
        expected[stem + "_WORD"] = word
        expected[stem + "_SHIFT"] = shift
        expected[stem + "_MASK"] = mask
        expected[stem + "_PROBE"] = mask
        expected[stem + "_GET"] = mask >> shift
        if stem in ("TAD_D_AADDR", "TAD_D_BADDR", "TAD_D_CADDR"):
            expected[stem + "_HI_WORD"] = word + 1
            expected[stem + "_HI_SHIFT"] = 0
            expected[stem + "_HI_MASK"] = 0xFF

    expected.update(SPEC_VALUES)

    passed = 0
    for name in sorted(expected):
        if name not in header:
            problems.append(f"{name}: missing from the header")
        elif header[name] != expected[name]:
            problems.append(f"{name}: header {header[name]:#x}, expected {expected[name]:#x}")
        else:
            passed += 1
    for name in sorted(set(header) - set(expected)):
        problems.append(f"{name}: printed by the header test but checked against nothing")

    for problem in problems:
        print("FAIL " + problem)
    print(f"{passed} passed, {len(problems)} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
