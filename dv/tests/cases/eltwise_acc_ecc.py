# Single and double flips in the accumulator word that holds x_a between an element-wise pair
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4540


def build(t):
    t.setup()
    ch = t.channels

    # a single flip: the B pass reads the corrected x_a and the result stays right
    case = eltwise_case(t, 6, 10, ch + 4, tm.EW_SUB, sa=0x0100, sb=0x00C0, za=0x05, zb=0xFB,
                        shift=9, tile=3, tag=0x44F0)
    t.clear_counters()
    t.inject("acc", 17 | 5 << 8, 20)
    run_case(t, case)
    t.check_alarms()
    t.counter("ECC_CE", 1)
    t.counter("ECC_UE", 0, 0)
    t.clear_alarms()

    # a double flip ends the job, and RESUME runs it again in full
    case = eltwise_case(t, 6, 10, ch + 4, tm.EW_MUL, ofmt=tm.INT32, sa=7, sb=0x0101,
                        za=0x05, zb=0xFB, tile=3, tag=0x44F1)
    t.inject("acc", 29 | (ch - 1) << 8, 3, 31)
    t.run_jobs(case["job"])
    if t.last_cause != tm.CAUSE["ECC_UE"]:
        raise ValueError("the model ends the job with %s" % tm.CAUSES[t.last_cause])
    t.check_alarms()
    t.clear_alarms()
    t.clear_err()
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.expect(*case["expect"])
    t.finish()
