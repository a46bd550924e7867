# The job state upset of end_hold_lockstep, after a job aborted late in its own hold
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import end_hold_lockstep  # noqa: E402

SEED = 1618


def build(t):
    end_hold_lockstep.build(t, cases=[(1, 0), (20, 0)], earlier_abort=14)
