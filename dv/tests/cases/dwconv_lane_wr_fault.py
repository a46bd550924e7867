# One bit of a lane's accumulator write flipped in a middle pass of a depthwise job
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dw_common import dw_case  # noqa: E402

SEED = 3808

# Bit 9 of channel 1's word, after the lane's own result check
WORD_BIT = 9
FLIP_CYCLES = 16

# The accumulator checks the word against the lane's predicted residue; the
# specification leaves the name of that mismatch to the checker that finds it
CAUSES = ["RESIDUE", "TRANSPORT"]
ALARMS = tm.ALM_RESIDUE | tm.ALM_TRANSPORT


def build(t):
    t.setup()
    ch = t.channels

    # tiles of 160 pixels, so ROWS at 600 falls in the fourth tap of the first group
    case = dw_case(t, 20, 20, 2 * ch, pad=(1, 1, 1, 1), tile=8, a_where="spm", b_where="spm",
                   tag=0xd800)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["RESIDUE"]})
    t.wait_event("counter", 600, tm.COUNTERS.index("ROWS"), timeout=40000, note="rows issued")
    t.fault("lane_wr_word", WORD_BIT, FLIP_CYCLES, mode="flip")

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

    # the same job again, checked in full; ERR_INFO keeps the cause that the
    # design chose above, so only its VALID and OVERFLOW bits are read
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
