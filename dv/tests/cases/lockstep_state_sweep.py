# Every bit of the tad_cmd job state upset in turn during a job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from lockstep_mismatch import upset_job  # noqa: E402

SEED = 2403

JOB_STATE_BITS = 3


def build(t):
    # a reset before each bit, so one outcome does not hide the next
    for bit in range(JOB_STATE_BITS):
        if bit:
            t.reset()
        t.setup()
        t.memcfg(latency=60, bp_w=32, bp_r=32, seed=6 + bit)
        upset_job(t, "cmd_state", bit, 0x2430 + bit)
    t.finish()
