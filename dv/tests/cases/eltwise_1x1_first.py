# A 1x1 element-wise tensor as the first job after each reset, and 1x1 jobs back to back
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4610


# The B row of a 1x1 tensor issues right after the A row that writes
# accumulator row 0, so each job checks the spacing between the two commands
# of a group. Each reset leaves the rows with the zero-fill, and the jobs
# after the first find the rows written by the job before.
def build(t):
    ch = t.channels
    firsts = [
        dict(in_c=ch, op=tm.EW_ADD, sa=0x0100, sb=0x0080, za=0x01, zb=0xFF, shift=8),
        dict(in_c=ch + 5, op=tm.EW_SUB, sa=0x0100, sb=0x0100, shift=8),
        dict(in_c=2 * ch, op=tm.EW_MUL, ofmt=tm.INT32, sa=5, sb=7, za=0x02, zb=0x03),
        dict(in_c=ch - 3, op=tm.EW_MAX, sa=3, sb=2, za=0x10, zb=0xF0, shift=2),
        dict(in_c=32, op=tm.EW_MIN, asigned=0, bsigned=0, osigned=0, sa=1, sb=1, ozp=0x40),
    ]
    for number, fields in enumerate(firsts):
        if number:
            t.reset()
        t.setup()
        t.memcfg(latency=20 + 10 * number, seed=number + 1)
        in_c = fields.pop("in_c")
        op = fields.pop("op")
        run_case(t, eltwise_case(t, 1, 1, in_c, op, tile=1, tag=0x4610 + number, **fields))
        t.check_alarms()

    # four 1x1 jobs in one doorbell, so each starts right after the last one ended
    cases = [eltwise_case(t, 1, 1, ch + 7 * n, op, sa=0x0100, sb=0x0100, shift=8, tile=1,
                          tag=0x4618 + n)
             for n, op in enumerate([tm.EW_ADD, tm.EW_SUB, tm.EW_MAX, tm.EW_MIN])]
    t.run_jobs(*[case["job"] for case in cases])
    for case in cases:
        t.expect(*case["expect"])
    t.check_alarms()
    t.finish()
