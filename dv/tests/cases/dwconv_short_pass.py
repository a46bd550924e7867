# 3x3 depthwise tiles of one row: passes at and under the full-rate length, weight stalls by STALL_B
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dw_common import dw_case  # noqa: E402

SEED = 1050

# Rows of a full-rate pass, TAD_ARRAY_OUT + TAD_CHANNELS + 6 with L = 8
FULL_RATE = {"large": 105, "small": 89}
PASSES = 9


# Each job is one tile of one output row and one channel group, so it runs
# nine passes. The first two passes find their B halves loaded. When passes
# are d rows short of the full-rate length, pass 3 waits d cycles for its
# half. It then ends d cycles later, which gives the reload for pass 4 that
# much more time, so only passes 3, 5, 7 and 9 wait and the job stalls 4d
# cycles. Each B read that loses its bank pair can add one cycle, so the lost
# grants that the testbench counts over the job bound the stall from above.
# The STALL_B of a pass well over the full-rate length is the reference, so
# the loads before the first pass drop out of the comparison.
def run(t, out_w, tag):
    case = dw_case(t, 1, out_w, t.channels, pad=(1, 1, 1, 1), tile=1, a_where="spm",
                   b_where="spm", c_where="spm", tag=tag)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    t.act("BLOST", 0, note="clear the lost B grants")
    t.run_jobs(case["job"])
    t.counter("ROWS", out_w * PASSES, out_w * PASSES)
    t.counter("STALL_SPACING", 0, 0)
    return case


def build(t):
    t.setup()
    t.memcfg(latency=40, seed=15)
    full = FULL_RATE[t.build]
    stall_b = tm.COUNTERS.index("STALL_B")
    waits = (PASSES - 1) // 2

    # reference, well over the full-rate length
    case = run(t, full + 15, 0x1050)
    t.act("BLOST", 1, 0, tm.NO_LIMIT, note="lost B grants of the long pass")
    t.act("CNTKEEP", stall_b, note="STALL_B of a long pass")
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])

    # This job loses some B grants where it is placed on both builds, which
    # shows that the count is watched at all
    case = run(t, full, 0x1051)
    t.act("BLOST", 1, 1, tm.NO_LIMIT, note="lost B grants at the full-rate length")
    t.act("CNTREL", stall_b, 0, 0, 1, note="STALL_B at the full-rate length")
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])

    # one row and six rows short (a tile of 99 pixels on the large build)
    for number, short in enumerate((1, 6)):
        case = run(t, full - short, 0x1052 + number)
        t.act("BLOST", 1, 0, tm.NO_LIMIT, note="lost B grants %d rows short" % short)
        t.act("CNTREL", stall_b, waits * short, waits * short, 1,
              note="STALL_B %d rows short" % short)
        t.run_jobs(*case["post"])
        t.expect(*case["expect"])
    t.check_alarms()
    t.finish()
