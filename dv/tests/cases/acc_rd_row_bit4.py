# Bit 4 of the accumulator read row flipped at the RAM for one read of a middle K pass
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_ctrl_common as acc  # noqa: E402

SEED = 3144


# The bit is the line address of the RAM macros, so the sideband keeps the issued row
def build(t):
    acc.run(t, "acc_rd_addr", 4, acc.pass_rows(0, 2, 100), tag=0x3144, mode="flip",
            trigger="acc_read")
