# One upset of the accumulator write enable register in the first pass of the second tile
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3109


# The register drops one write of pass 0 of tile 1. The copy of the write
# enable built from the row sideband still wants it, so the job ends with
# TRANSPORT in the next cycle, long before pass 1 reads the row.
def build(t):
    address_common.run(t, "acc_wr_en", 0, rows_before=330, cycles=1, tag=0x3109, mode="upset",
                       causes=["TRANSPORT"])
