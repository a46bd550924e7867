# One seed bit of element lane 4 flipped during an ELTWISE multiply whose
# x_b are all multiples of 3, then the job resumed and checked in full
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case  # noqa: E402

SEED = 4750

# With sb = 3 the wrong product is still 0 mod 3, so the product check
# alone cannot see this fault
SEED_BIT = 6
SCALE_B = 3

# A few windows apart, as in eltwise_minmax_select_fault, because the seed
# is not used in the A half of a group
WINDOWS = 3
FLIP_CYCLES = 4
GAP = 30

# The seed's own check may report either name
CAUSES = ["RESIDUE", "TRANSPORT"]
ALARMS = tm.ALM_RESIDUE | tm.ALM_TRANSPORT


def build(t):
    t.setup()
    ch = t.channels

    # raw products in INT32, both operands resident so rows flow without stalls
    case = eltwise_case(t, 16, 16, 2 * ch, tm.EW_MUL, ofmt=tm.INT32, sb=SCALE_B, a_where="spm",
                        b_where="spm", tile=4, tag=0x4750)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["RESIDUE"]})
    t.wait_event("counter", 300, tm.COUNTERS.index("ROWS"), timeout=40000, note="rows issued")
    for _ in range(WINDOWS):
        t.fault("elem_seed", SEED_BIT, FLIP_CYCLES, mode="flip")
        t.wait(GAP)

    # alarm and error cause
    t.act("WAITIRQ", 100000)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED, tm.ST_HALTED, 100000, note="halted")
    t.rd("RING_HEAD", t.head)
    t.rd("LAST_JOB", t.last_job)
    t.rd_set("LAST_CAUSE", [tm.CAUSE[name] for name in CAUSES], 0x1F)
    t.rd_set("ERR_INFO", [tm.CAUSE[name] for name in CAUSES], 0x1F)
    t.rd("ERR_INFO", tm.ERRI_VALID | index << 16, 0xFFFF0100)
    t.rd("ALARM", tm.ALM_UE, tm.ALM_UE | tm.ALM_ECC_UE | tm.ALM_LOCKSTEP)
    t.act("RDNZ", tm.CSR["ALARM"], ALARMS, note="mechanism")
    t.act("ALARMS", 0, 1)
    t.rd("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE, tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_DONE)
    t.wr("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE, note="clear IRQ_STATUS")
    t.irq_status = 0
    t.wr("ALARM", 0x7F03, note="clear alarms")
    t.alarm = 0
    t.act("ALARMS", 0, 0)
    t.clear_err()

    # the same job again, in full
    t.resume()
    t.wait_irq()
    t.rd("RING_HEAD", t.head)
    t.rd("LAST_JOB", t.last_job)
    t.rd("LAST_CAUSE", 0, 0x1F)
    t.rd("STATUS", 0, tm.ST_HALTED | tm.ST_FATAL)
    t.rd("ERR_INFO", 0, tm.ERRI_VALID | tm.ERRI_OVERFLOW)
    t.check_alarms()
    t.expect(*case["expect"])
    t.finish()
