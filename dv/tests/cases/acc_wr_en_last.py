# A stray accumulator write in the last K pass, which writes nothing
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_ctrl_common as acc  # noqa: E402

SEED = 3123


# The write enable register is set for one cycle about 100 rows into pass 3
# of tile 0, long after the last write of pass 2
def build(t):
    acc.run(t, "acc_wr_en", 0, acc.pass_rows(0, 3, 100), tag=0x3123)
