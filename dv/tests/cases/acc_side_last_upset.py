# The last flag of one row flipped in the accumulator's row sideband delay line
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3110

# Bit 2 of a sideband entry is the row's last flag
LAST_BIT = 2


# The row in entry 40 belongs to a middle pass, so the flip would send it to
# tad_ppu instead of the RAM. The parity of the control bits that runs beside
# the line disagrees at entry TAD_ARRAY_OUT, and the job ends with TRANSPORT.
def build(t):
    address_common.run(t, "acc_side", LAST_BIT, rows_before=330, cycles=1, tag=0x3110,
                       mode="upset", causes=["TRANSPORT"])
