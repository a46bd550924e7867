# Self-tests in the fatal state while the aborted COPY's held read data arrives
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import selftest_fatal_hold_common as common  # noqa: E402

SEED = 4301

# Releases of the held data: before the self-test, cycles into it (the drain
# of 16 bursts takes about 512 cycles, and the DMA step comes late in the
# self-test), and after it
RELEASES = ["before", 0, 480, 830, 880, 930, 960, "after"]


def build(t):
    common.run(t, RELEASES, write=False)
