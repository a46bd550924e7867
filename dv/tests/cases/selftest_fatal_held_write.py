# Self-tests in the fatal state before, during and after the drain of the aborted COPY's held writes
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import selftest_fatal_hold_common as common  # noqa: E402

SEED = 4302

# Releases of the held W and B channels: before the self-test, cycles into
# it (the drain of 8 bursts takes about 256 cycles), and after it
RELEASES = ["before", 0, 580, 780, 880, "after"]


def build(t):
    common.run(t, RELEASES, write=True)
