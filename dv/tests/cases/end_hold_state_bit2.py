# The job state upset of end_hold_lockstep on bit 2, which starts a descriptor fetch in the hold
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import end_hold_lockstep  # noqa: E402

SEED = 1622


def build(t):
    end_hold_lockstep.build(t, cases=[(1, 0), (1, 6), (1, 11), (20, 6)], bit=2)
