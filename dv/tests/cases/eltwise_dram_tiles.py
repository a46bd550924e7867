# B in DRAM with slots that hold all of B: element-wise B still moves one band per tile
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4490


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_ar=30, bp_r=30, seed=49)
    ch = t.channels
    cases = [
        eltwise_case(t, 8, 8, 32, tm.EW_ADD, sa=0x0100, sb=0x0100, za=0x04, zb=0xFC,
                     shift=9, tile=4, staging={"b": 4096}, tag=0x44A0),
        eltwise_case(t, 9, 8, ch + 5, tm.EW_SUB, asigned=0, bsigned=0, osigned=0, za=0x80,
                     zb=0x80, ozp=0x80, tile=3, staging={"a": 8192, "b": 8192},
                     b_where="dram", a_where="spm", tag=0x44A1),
    ]
    for case in cases:
        g = t.engine.geometry(case["job"])
        whole = g["in_h"] * g["in_w"] * g["a_pixel"]
        if case["job"].b_slot < whole or g["tile_rows"] >= g["in_h"]:
            raise ValueError("job %#x: B must fit one slot and the job needs several tiles"
                             % case["job"].tag)
        run_case(t, case)
    t.finish()
