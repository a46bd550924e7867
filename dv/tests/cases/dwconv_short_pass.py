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
# nine passes. The first two passes find their B halves loaded, and from the
# third on a pass shorter than the full-rate length waits for its half. The
# STALL_B of a pass well over that length is kept as the reference, so the
# loads before the first pass drop out of the comparison.
def run(t, out_w, tag):
    case = dw_case(t, 1, out_w, t.channels, pad=(1, 1, 1, 1), tile=1, a_where="spm",
                   b_where="spm", c_where="spm", tag=tag)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    t.run_jobs(case["job"])
    t.counter("ROWS", out_w * PASSES, out_w * PASSES)
    t.counter("STALL_SPACING", 0, 0)
    return case


def build(t):
    t.setup()
    t.memcfg(latency=40, seed=15)
    full = FULL_RATE[t.build]
    stall_b = tm.COUNTERS.index("STALL_B")

    # reference and the full-rate length, which must not wait longer
    for number, out_w in enumerate((full + 15, full)):
        case = run(t, out_w, 0x1050 + number)
        if number == 0:
            t.act("CNTKEEP", stall_b, note="STALL_B of a long pass")
        else:
            t.act("CNTREL", stall_b, 0, 0, note="STALL_B at the full-rate length")
        t.run_jobs(*case["post"])
        t.expect(*case["expect"])

    # five rows short (a tile of 100 pixels on the large build): passes 3 to 9 stall
    case = run(t, full - 5, 0x1052)
    t.act("CNTREL", stall_b, PASSES - 2, tm.NO_LIMIT, note="STALL_B five rows short")
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])
    t.check_alarms()
    t.finish()
