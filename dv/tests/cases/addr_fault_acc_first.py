# One accumulator write lost in the first pass of the second tile
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3107

# Bit of the published write row that is flipped
ACC_BIT = 0


# The write in flight at this point belongs to the first pass of tile 1, so
# the row that misses it still holds the word of pass 2 of tile 0. Pass 3 of
# tile 0 wrote nothing, so that word has the B half of the lost write, and
# only a generation that counts writing passes tells the two apart.
def build(t):
    address_common.run(t, "acc_addr", ACC_BIT, rows_before=330, cycles=1, tag=0x3107,
                       causes=["ECC_UE"])
