# All four scratchpad ports on one bank pair, each granted alone in turn
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from contention_common import check_grants, contention_case, copy_out, load_input  # noqa: E402

SEED = 5150

# Grants of DMA, A, B and write-back alone, as the cover checker sees them
PATTERNS = (0b0001, 0b0010, 0b0100, 0b1000)
ROUNDS = ((40, 0), (60, 32), (40, 64), (80, 0), (40, 16), (50, 0), (40, 48), (60, 0))


def build(t):
    t.setup()
    tag = 0x5150
    for number, (latency, backpressure) in enumerate(ROUNDS):
        case = contention_case(t, tag, number)
        t.memcfg(latency=latency, bp_r=backpressure, seed=number + 1)
        load_input(t, case, tag + 1)
        t.clear_counters()
        t.run_jobs(case["job"])
        t.counter("ECC_CE", 0, 0)
        copy_out(t, case, tag + 2)
        check_grants(t, PATTERNS, 0, "after round %d" % number)
        tag += 0x10
    t.check_alarms()
    check_grants(t, PATTERNS, 1, "one port granted alone while all four request")
    t.finish()
