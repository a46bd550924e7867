# One accumulator write lost in a middle K pass
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_ctrl_common as acc  # noqa: E402

SEED = 3121


# Pass 1 of tile 0 reads what pass 0 wrote and writes what pass 2 reads
def build(t):
    acc.run(t, "acc_wr_en", 0, acc.pass_rows(0, 1, 100), tag=0x3121, trigger="acc_write")
