# One accumulator write lost in the first K pass of the first tile
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_ctrl_common as acc  # noqa: E402

SEED = 3120


# The upset waits for a cycle in which the write enable register is set,
# about 30 rows into pass 0, whose rows were last written by the zero-fill
def build(t):
    acc.run(t, "acc_wr_en", 0, acc.pass_rows(0, 0, 100), tag=0x3120, trigger="acc_write")
