# Upsets of an element lane's product register in a depthwise job, then a
# long depthwise job that must raise no alarm
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dw_common import dw_case, run_case  # noqa: E402

SEED = 3606

# Bit of the 27-bit product that is flipped. Any bit will do, because no
# power of two is a multiple of 3.
PRODUCT_BIT = 9
UPSETS = 4

# The wrong sum also leaves the lane with its predicted residue, so a
# transport check downstream may fire as well; every other alarm bit must stay clear
ALARM_MASK = 0x7F03 & ~tm.ALM_TRANSPORT


def build(t):
    t.setup()
    ch = t.channels

    # one bit of lane 3's product flipped in four rows in a row, once the
    # job is well under way
    case = dw_case(t, 20, 20, 2 * ch, pad=(1, 1, 1, 1), tile=8, a_where="spm", b_where="spm",
                   tag=0xd600)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["RESIDUE"]})
    t.wait_event("counter", 600, tm.COUNTERS.index("ROWS"), timeout=40000, note="rows issued")
    for _ in range(UPSETS):
        t.fault("elem_prod", PRODUCT_BIT, mode="upset")
        t.wait(1)
    t.wait_irq()
    t.check_ring()
    t.rd("ALARM", tm.ALM_UE | tm.ALM_RESIDUE, ALARM_MASK)
    t.act("ALARMS", 0, 1)
    t.counter("RESIDUE", 1)
    t.wr("ALARM", 0x7F03, note="clear alarms")
    t.alarm = 0
    t.act("ALARMS", 0, 0)
    t.clear_err()
    t.skip_resume()

    # a longer layer on the same engine, checked in full, with no alarm and
    # no safety event counted
    case = dw_case(t, 24, 24, 2 * ch, pad=(1, 1, 1, 1), padv=0xFD, tile=8, a_where="spm",
                   b_where="spm", tag=0xd610)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    run_case(t, dict(case, pre=[]))
    t.check_alarms()
    for name in ("ECC_CE", "ECC_UE", "RESIDUE", "TRANSPORT", "LOCKSTEP"):
        t.counter(name, 0, 0)
    rows = 24 * 24 * 9 * t.engine.geometry(case["job"])["groups"]
    t.counter("ROWS", rows, rows)
    t.finish()
