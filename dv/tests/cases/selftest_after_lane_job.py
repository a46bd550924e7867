# CTRL.SELFTEST after a depthwise job and after an element-wise job, then a
# depthwise job checked in full
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dw_common  # noqa: E402
import eltwise_common  # noqa: E402
from selftest import passed, start  # noqa: E402

SEED = 2690


def build(t):
    t.setup()
    ch = t.channels

    # the lane mode of the last job must not reach the self-test's array tiles
    case = dw_common.dw_case(t, 12, 12, 2 * ch, pad=(1, 1, 1, 1), tile=6, a_where="spm",
                             b_where="spm", tag=0x2690)
    dw_common.run_case(t, case)
    start(t)
    passed(t)

    case = eltwise_common.eltwise_case(t, 8, 8, 2 * ch, tm.EW_MAX, tile=4, tag=0x2691)
    eltwise_common.run_case(t, case)
    start(t)
    passed(t)

    # the engine still runs a lane job right after the second self-test
    case = dw_common.dw_case(t, 16, 16, 2 * ch, pad=(1, 1, 1, 1), padv=0xFD, tile=8,
                             a_where="spm", b_where="spm", tag=0x2692)
    t.clear_counters()
    dw_common.run_case(t, case)
    t.check_alarms()
    for name in ("ECC_UE", "RESIDUE", "TRANSPORT", "LOCKSTEP"):
        t.counter(name, 0, 0)
    t.finish()
