# One accumulator write lost in the first pass of the second tile
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3107


# The write enable register is upset while the first pass of tile 1 writes,
# so one row keeps the word of pass 2 of tile 0. Pass 3 of tile 0 wrote
# nothing, so that word has the B half of the lost write, and only a
# generation that counts writing passes tells the two apart.
def build(t):
    address_common.run(t, "acc_wr_en", 0, rows_before=330, cycles=1, tag=0x3107, mode="upset",
                       causes=["ECC_UE"])
