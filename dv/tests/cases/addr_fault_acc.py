# An accumulator write row bit flipped for 64 cycles in mid-job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3102

# Bit of the published write row that is flipped
ACC_BIT = 0


# The flipped row goes to the encoder and the write address alike, so the
# word lands in the other row with a valid code, and the row parity carried
# from issue is what flags it.
def build(t):
    address_common.run(t, "acc_addr", ACC_BIT, rows_before=330, cycles=64, tag=0x3102,
                       causes=["TRANSPORT"])
