# The job state upset of end_hold_lockstep on bit 1, which takes the job end early
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import end_hold_lockstep  # noqa: E402

SEED = 1621


def build(t):
    end_hold_lockstep.build(t, cases=[(1, 0), (1, 6), (1, 11), (20, 6)], bit=1)
