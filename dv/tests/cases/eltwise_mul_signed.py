# Every operation on signed values of both signs, with scales of one and zero points of zero
import os
import sys

import numpy as np

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4480

# every pair of these meets in channels 0 to 10: a by row, b by column
EDGES = [-128, -127, -3, -2, -1, 0, 1, 2, 3, 126, 127]


def operands(t, ch):
    size = len(EDGES)
    a = t.rand_elems((size, size, ch), tm.INT8, 1)
    b = t.rand_elems((size, size, ch), tm.INT8, 1)
    for row, a_value in enumerate(EDGES):
        for col, b_value in enumerate(EDGES):
            a[row, col, :size] = a_value
            b[row, col, :size] = b_value
    return a, b


def build(t):
    t.setup()
    ch = t.channels
    size = len(EDGES)
    a, b = operands(t, ch)
    if not ((a < 0) & (b > 0)).any() or not ((a > 0) & (b < 0)).any():
        raise ValueError("the operands miss a pair of mixed signs")

    # raw r in INT32, then through the requantizer to INT8
    cases = []
    for op in (tm.EW_ADD, tm.EW_SUB, tm.EW_MUL, tm.EW_MAX, tm.EW_MIN):
        cases.append(eltwise_case(t, size, size, ch, op, ofmt=tm.INT32, a_vals=a, b_vals=b,
                                  tile=size, tag=0x4480 + op))
    for op in (tm.EW_MUL, tm.EW_MIN):
        cases.append(eltwise_case(t, size, size, ch, op, ofmt=tm.INT8, a_vals=a, b_vals=b,
                                  shift=6, ozp=0xFF, tile=size, a_where="spm", tag=0x4488 + op))

    # scales that carry negative products past 2^31
    cases.append(eltwise_case(t, size, size, ch, tm.EW_MUL, ofmt=tm.INT32, sa=0xFFFF,
                              sb=0xFFFF, a_vals=a, b_vals=b, tile=size, tag=0x4490))
    values = np.asarray(cases[-1]["a"], dtype=object) * 0xFFFF * (
        np.asarray(cases[-1]["b"], dtype=object) * 0xFFFF)
    if not (values < -(1 << 31)).any():
        raise ValueError("no product wraps")
    for case in cases:
        run_case(t, case)
    t.check_alarms()
    t.finish()
