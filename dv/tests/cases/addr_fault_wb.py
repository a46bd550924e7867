# A write-back address bit flipped for 96 cycles in the last pass of a tile.
# The fault must still be held when the abort starts, which 64 cycles no
# longer gave on the large build with this release's timing.
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3103

# Bit of the published address that is flipped
WB_BIT = 0


def build(t):
    address_common.run(t, "wb_addr", WB_BIT, rows_before=200, cycles=96, tag=0x3103,
                       reset_before_retry=True, fatal=True)
