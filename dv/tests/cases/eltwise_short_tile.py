# Element-wise tiles shorter than the pass spacing: a 1x1 tensor first after reset, one-row tiles
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4470


def build(t):
    t.setup()
    ch = t.channels
    cases = [
        # the accumulator holds only what reset left there
        eltwise_case(t, 1, 1, ch, tm.EW_ADD, sa=0x0100, sb=0x0080, za=0x01, zb=0xFF, shift=8,
                     tile=1, tag=0x4470),
        # one-row tiles of seven pixels, resident, one group and then two
        eltwise_case(t, 7, 7, 32, tm.EW_SUB, sa=0x0100, sb=0x0100, shift=8, a_where="spm",
                     b_where="spm", c_where="spm", tile=1, tag=0x4471),
        eltwise_case(t, 7, 7, ch + 5, tm.EW_MAX, sa=3, sb=2, za=0x10, zb=0xF0, shift=2,
                     a_where="spm", b_where="spm", tile=1, tag=0x4472),
        # a last tile of one row of three pixels, in DRAM
        eltwise_case(t, 9, 3, ch - 1, tm.EW_MUL, ofmt=tm.INT32, sa=5, sb=7, za=0x02, zb=0x03,
                     tile=4, tag=0x4473),
        # a 1x1 tensor again, now after jobs that left other values in every row
        eltwise_case(t, 1, 1, 2 * ch, tm.EW_MIN, asigned=0, bsigned=0, osigned=0, sa=1, sb=1,
                     ozp=0x40, tile=1, tag=0x4474),
    ]
    for case in cases:
        run_case(t, case)
    t.check_alarms()
    t.finish()
