# A lane transport upset in the self-test's depthwise step is held back, while the same upset in a job ends it
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dw_common import dw_case  # noqa: E402

SEED = 6105

# Bit 3 is the high residue bit of row word 1, which lanes 4 to 7 read. The
# self-test reads its depthwise row from the zero-filled top of the
# scratchpad, and the job's input is zero in those four channels, so in both
# the residue moves from 0 to 2. Code 3 would trip a testbench assertion.
RES_BIT = 3
ZERO_CHANNELS = slice(4, 8)


def build(t):
    t.setup()
    t.memcfg(latency=40, seed=61)

    # The upset in a depthwise job is a transport error of that job
    channels = 2 * t.channels
    acts = t.rand_elems((12, 12, channels), tm.INT8, 1)
    for chunk in range(0, channels, 32):
        acts[:, :, chunk:chunk + 32][:, :, ZERO_CHANNELS] = 0
    case = dw_case(t, 12, 12, channels, pad=(1, 1, 1, 1), tile=4, a_where="spm",
                   b_where="spm", acts=acts, tag=0x6105)
    t.run_jobs(*case["pre"])
    t.clear_counters()
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["TRANSPORT"]})
    t.wait_event("counter", 200, tm.COUNTERS.index("ROWS"), timeout=40000, note="rows issued")
    t.fault("lane_row_res", RES_BIT, 1, mode="flip", trigger="lane_row")
    t.act("WAITIRQ", 100000)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED, tm.ST_HALTED, 30000, note="halted")
    t.fault_off("lane_row_res")
    t.rd("LAST_CAUSE", tm.CAUSE["TRANSPORT"], 0x1F)
    t.rd("ALARM", tm.ALM_UE | tm.ALM_TRANSPORT, tm.ALM_UE | tm.ALM_TRANSPORT)
    t.counter("TRANSPORT", 1)
    t.reset()

    # The same upset on the first lane row of a self-test started from CTRL,
    # which is the depthwise row, sets nothing and the self-test passes
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.clear_counters()
    t.fault("lane_row_res", RES_BIT, 1, mode="flip", trigger="lane_row")
    t.wr("IRQ_ENABLE", tm.IRQ_STDONE)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    t.act("STWAIT", 3, tm.ST_STDONE, tm.ST_STDONE, 5000, note="self-test from CTRL")
    t.fault_off("lane_row_res")
    t.rd("IRQ_STATUS", tm.IRQ_STDONE)
    t.wr("IRQ_STATUS", tm.IRQ_STDONE, note="clear IRQ_STATUS")
    t.wr("IRQ_ENABLE", t.irq_enable)
    t.rd("STATUS", tm.ST_STDONE | tm.ST_STPASS, tm.ST_STDONE | tm.ST_STPASS | tm.ST_HALTED)
    t.rd("SELFTEST_FIRED", tm.FIRED_REACHED)
    t.check_alarms()
    t.rd("ERR_INFO", 0)
    t.rd("LAST_CAUSE", 0)
    t.counter("TRANSPORT", 0, 0)

    # and a job then runs in full
    case = dw_case(t, 8, 8, t.channels, pad=(1, 1, 1, 1), tile=4, a_where="spm",
                   b_where="spm", tag=0x6106)
    t.run_jobs(*case["pre"], case["job"], *case["post"])
    t.check_alarms()
    t.expect(*case["expect"])
    t.finish()
