# A PPU pixel address bit flipped for 64 cycles as the last pass of a tile starts
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3108

# Bit of the pixel byte address that is flipped, the lowest scratchpad row bit
PIX_BIT = 5


# The window must cover rows taken after a tile's first row, because the
# first row loads the counter from the tile entry.
def build(t):
    address_common.run(t, "ppu_pix", PIX_BIT, rows_before=200, cycles=64, tag=0x3108,
                       mode="flip", reset_before_retry=True, causes=["LOCKSTEP"])
