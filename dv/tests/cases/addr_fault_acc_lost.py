# One accumulator write lost in the first pass of the second tile
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3107


# The tile row select of the RAM write is flipped for one cycle while the
# first pass of tile 1 writes, so the write lands 128 rows away, outside the
# tile, and its own row keeps the word of pass 2 of tile 0. The fault is past
# the write enable and row checks of tad_acc, so only the generation sees it.
# Pass 3 of tile 0 wrote nothing, so that word has the B half of the lost
# write, and only a generation that counts writing passes tells the two apart.
def build(t):
    address_common.run(t, "acc_wr_sel", 0, rows_before=330, cycles=1, tag=0x3107, mode="flip",
                       causes=["ECC_UE"])
