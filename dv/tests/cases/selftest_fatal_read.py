# A self-test in the fatal state while the drain's held read bursts come in
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import selftest_fatal_common as common  # noqa: E402

SEED = 2620


def build(t):
    common.run(t, "read")
