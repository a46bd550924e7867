# A resident element-wise add of 384 pixels in two channel groups: rows per busy cycle
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case  # noqa: E402

SEED = 4410


def build(t):
    t.setup()
    ch = t.channels
    in_h, in_w, in_c = 16, 24, 2 * ch
    case = eltwise_case(t, in_h, in_w, in_c, tm.EW_ADD, sa=0x0100, sb=0x00C0, za=0x05,
                        zb=0xFB, shift=9, ozp=0x02, a_where="spm", b_where="spm",
                        c_where="spm", tile=8, tag=0x4410)
    t.run_jobs(*case["pre"])

    # the job alone between two counter clears
    t.clear_counters()
    t.run_jobs(case["job"])
    if t.halted:
        raise ValueError("the model rejects the job: %s" % tm.CAUSES[t.last_cause])
    groups = tm.ceil_div(in_c, ch)
    out_rows = in_h * in_w * groups
    t.counter("ROWS", 2 * out_rows, 2 * out_rows)
    t.counter("JOBS", 1, 1)

    # one row per cycle at best, so one output row every two cycles
    busy = tm.COUNTERS.index("BUSY")
    t.act("RATE", tm.COUNTERS.index("ROWS"), busy, 800, note="rows per busy cycle")
    t.act("RATE", 1 << 31 | out_rows, busy, 0, note="output rows per busy cycle")
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])
    t.finish()
