# A self-test in the fatal state while the drain completes held write bursts
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import selftest_fatal_common as common  # noqa: E402

SEED = 2621


def build(t):
    common.run(t, "write")
