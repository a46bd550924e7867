# Tiles whose output rows lie wholly in the padding, with DECERR right after the input tensor
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case, reference  # noqa: E402
from dw_common import cross_check, dw_case  # noqa: E402

SEED = 4021


def pad_only_rows(case):
    """Output rows whose taps all fall in the top or bottom padding."""
    d = case["job"]
    rows = []
    for oh in range(d.out_h):
        reach = [oh * d.sh - d.pt + kr * d.dh for kr in range(d.kh)]
        if all(ih < 0 or ih >= d.in_h for ih in reach):
            rows.append(oh)
    return rows


def check_case(case, top, bottom):
    """The case must have a tile wholly in the padding on each side asked for."""
    d = case["job"]
    tile = min(d.tile, d.out_h)
    starts = range(0, d.out_h, tile)
    below = [oh for oh in starts if oh * d.sh - d.pt >= d.in_h]
    above = [oh for oh in starts
             if (min(oh + tile, d.out_h) - 1) * d.sh - d.pt + (d.kh - 1) * d.dh < 0]
    if bottom and not below:
        raise ValueError("job %#x has no tile below the input" % d.tag)
    if top and not above:
        raise ValueError("job %#x has no tile above the input" % d.tag)


def run_guarded(t, case):
    """Runs the job with up to 4 KiB after the input answering DECERR, then
    checks that it succeeded. The range stops at the job's own B or C in
    DRAM. Resident operands are copied in first, since their DRAM images may
    sit inside it."""
    d = case["job"]
    if case["pre"]:
        t.run_jobs(*case["pre"])
    end = d.a_addr + d.in_h * d.a_line
    stop = [end + 4096] + [addr for addr, res in ((d.b_addr, d.b_res), (d.c_addr, d.c_res))
                           if not res and addr >= end]
    t.error_range(0, "rd", tm.RESP_DECERR, end, min(stop) - end)
    t.run_jobs(d)
    if t.halted or t.last_cause:
        raise ValueError("the model fails job %#x with cause %s"
                         % (d.tag, tm.CAUSES[t.last_cause]))
    t.clear_error_ranges()
    if case["post"]:
        t.run_jobs(*case["post"])
    t.expect(*case["expect"])


def build(t):
    t.setup()
    t.memcfg(latency=120, bp_ar=32, bp_r=32, seed=4021)
    ch = t.channels

    # 2 x 3 input of 32 packed bytes per pixel, 2x2 kernel, padding 2 on
    # every side, one row per tile: output rows 0 and 4 see only padding
    case = conv_case(t, 2, 3, 32, ch, kernel=(2, 2), pad=(2, 2, 2, 2), tile=1,
                     b_where="spm", padv=0x05, tag=0xe00)
    if case["out"] != (5, 6) or case["job"].a_line != 96:
        raise ValueError("job 0xe00 does not have the shape of the reported case")
    check_case(case, top=True, bottom=True)
    rows = pad_only_rows(case)
    if rows != [0, 4]:
        raise ValueError("job 0xe00 does not have padding-only rows 0 and 4")
    values = reference(t, case).reshape(5, 6, -1)
    zero_pad = reference(t, case, padv=0).reshape(5, 6, -1)
    if not (values[rows] != zero_pad[rows]).any(axis=-1).all():
        raise ValueError("job 0xe00: a pad-only pixel does not depend on the pad value")
    run_guarded(t, case)

    # bottom padding well past the kernel: the last tile of two rows starts
    # at input row 8, and the first two lie wholly in the top padding
    case = conv_case(t, 2, 3, 32, ch + 3, kernel=(3, 3), pad=(6, 1, 15, 1), out=(15, 3),
                     tile=2, padv=0xFB, tag=0xe01)
    check_case(case, top=True, bottom=True)
    run_guarded(t, case)

    # stride 2 and dilation 2 with a pixel gap, so the band moves as planes of
    # pixel lines, and a tile that overlaps the input by one row
    case = conv_case(t, 5, 4, 40, ch, kernel=(2, 3), stride=(2, 1), dilation=(2, 2),
                     pad=(4, 2, 9, 2), tile=2, pix_gap=32, padv=0x7F, tag=0xe02)
    check_case(case, top=False, bottom=True)
    run_guarded(t, case)

    # depthwise, unsigned input padded with its zero point
    case = dw_case(t, 3, 4, ch + 5, kernel=(3, 2), dilation=(2, 1), pad=(7, 1, 12, 1),
                   tile=3, asigned=0, padv=128, tag=0xe03)
    check_case(case, top=True, bottom=True)
    cross_check(t, case)
    run_guarded(t, case)

    t.counter("JOBS", t.jobs_ended, t.jobs_ended)
    t.finish()
