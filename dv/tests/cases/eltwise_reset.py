# Global reset in the middle of an element-wise job in DRAM, then a new ring and job
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4530


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_w=64, bp_r=64, seed=53)
    ch = t.channels
    lost = eltwise_case(t, 16, 16, 2 * ch, tm.EW_MUL, ofmt=tm.INT32, sa=3, sb=5, tile=4,
                        tag=0x44E0)
    index, = t.submit(lost["job"])
    t.doorbell(outcomes={index: "lost"})
    t.wait(1500)
    t.act("MEMBUSY", 3, note="reads or writes outstanding")
    t.reset(cycles=4)

    # the accumulator and the lanes keep nothing from the lost job
    t.setup()
    t.memcfg(latency=150, bp_w=64, bp_r=64, seed=54)
    case = eltwise_case(t, 8, 8, 2 * ch, tm.EW_ADD, sa=0x0100, sb=0x0100, za=0x01,
                        zb=0x01, shift=9, tile=2, tag=0x44E1)
    run_case(t, case)
    case = eltwise_case(t, 6, 6, ch + 1, tm.EW_MIN, sa=0x0080, sb=0x0100, shift=7,
                        a_where="spm", b_where="spm", c_where="over_a", tile=3, tag=0x44E2)
    run_case(t, case)
    t.finish()
