# Software abort with element-wise rows in the lanes, then the job again and a new one
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4520


def build(t):
    t.setup()
    ch = t.channels

    # rows issued back to back (3,072 large, 1,536 small), aborted a third of the way in
    in_h = 24 if ch == 32 else 12
    case = eltwise_case(t, in_h, 32, 2 * ch, tm.EW_MAX, sa=0x0100, sb=0x00C0, za=0x03,
                        zb=0xFD, shift=8, a_where="spm", b_where="spm", c_where="spm",
                        tile=8, tag=0x44D0)
    rows = 2 * in_h * 32 * 2
    t.run_jobs(*case["pre"])
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
    t.wait(200 + rows // 3)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    t.wait_irq()
    t.check_ring()
    t.rd("STATUS", 0, tm.ST_FATAL | tm.ST_ABORTING)
    t.check_alarms()
    t.clear_err()

    # RESUME runs the aborted job again, in full
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.run_jobs(*case["post"])
    t.expect(*case["expect"])

    # and a new element-wise job behind latency and backpressure
    t.memcfg(latency=150, bp_ar=40, bp_r=40, bp_aw=40, bp_w=40, seed=52)
    case = eltwise_case(t, 5, 9, ch + 2, tm.EW_SUB, asigned=0, osigned=0, za=0x40, zb=0x02,
                        sa=0x0100, sb=0x0080, shift=8, ozp=0x80, tile=2, tag=0x44D1)
    run_case(t, case)
    t.check_alarms()
    t.finish()
