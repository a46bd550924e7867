# A resident 3x3 depthwise layer with passes of 256 rows: rows issued per busy cycle
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dw_common import dw_case  # noqa: E402

SEED = 3707

# No target is stated for depthwise jobs; this bound only catches a lane
# path that has fallen far below one row per cycle.
LEAST_ROWS_PER_BUSY_CYCLE = 0.5


def build(t):
    t.setup()
    in_h, in_w, channels = 32, 32, 4 * t.channels
    case = dw_case(t, in_h, in_w, channels, pad=(1, 1, 1, 1), tile=8, a_where="spm",
                   b_where="spm", c_where="spm", tag=0xd700)
    g = t.engine.geometry(case["job"])
    assert g["tile_pixels"] == 256

    t.run_jobs(*case["pre"])
    t.clear_counters()
    t.run_jobs(case["job"])
    if t.halted:
        raise ValueError("the model rejects the job: %s" % tm.CAUSES[t.last_cause])
    rows = in_h * in_w * 9 * g["groups"]
    t.counter("ROWS", rows, rows)
    t.counter("JOBS", 1, 1)
    t.act("RATE", tm.COUNTERS.index("ROWS"), tm.COUNTERS.index("BUSY"),
          int(LEAST_ROWS_PER_BUSY_CYCLE * 1000), note="rows per busy cycle")
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])
    t.finish()
