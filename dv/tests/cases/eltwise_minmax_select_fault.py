# Max and min select of element lane 0 flipped during ELTWISE max and min
# jobs, each job then resumed and checked in full
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case  # noqa: E402

SEED = 4730

# Windows of a few cycles, far enough apart that one of them falls in the
# combining half of a group even when another lands in the A half, where the
# select is not used
WINDOWS = 3
FLIP_CYCLES = 4
GAP = 30


def faulted_job(t, case):
    t.run_jobs(*case["pre"])
    t.clear_counters()
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["RESIDUE"]})
    t.wait_event("counter", 300, tm.COUNTERS.index("ROWS"), timeout=40000, note="rows issued")
    for _ in range(WINDOWS):
        t.fault("elem_take_m", 0, FLIP_CYCLES, mode="flip")
        t.wait(GAP)

    # alarm and error cause
    t.act("WAITIRQ", 100000)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED, tm.ST_HALTED, 100000, note="halted")
    t.rd("RING_HEAD", t.head)
    t.rd("LAST_JOB", t.last_job)
    t.rd("LAST_CAUSE", tm.CAUSE["RESIDUE"], 0x1F)
    t.rd("ERR_INFO", tm.ERRI_VALID | index << 16 | tm.CAUSE["RESIDUE"], 0xFFFF011F)
    t.rd("ALARM", tm.ALM_UE | tm.ALM_RESIDUE, 0x7F03 & ~tm.ALM_TRANSPORT)
    t.act("ALARMS", 0, 1)
    t.counter("RESIDUE", 1)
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


def build(t):
    t.setup()
    ch = t.channels

    # signed operands in tiles of 64 pixels, both resident so rows flow
    # without DRAM stalls
    for op, tag in ((tm.EW_MAX, 0x4730), (tm.EW_MIN, 0x4731)):
        case = eltwise_case(t, 16, 16, 2 * ch, op, a_where="spm", b_where="spm", tile=4, tag=tag)
        faulted_job(t, case)
    t.finish()
