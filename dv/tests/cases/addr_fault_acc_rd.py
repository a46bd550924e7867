# An accumulator read line bit flipped at the RAM for 64 cycles in mid-job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3106

# Bit of the published read line that is flipped
ACC_RD_BIT = 0


def build(t):
    address_common.run(t, "acc_rd_addr", ACC_RD_BIT, rows_before=330, cycles=64, tag=0x3106,
                       causes=["ECC_UE"])
