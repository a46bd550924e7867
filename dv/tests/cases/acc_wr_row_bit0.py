# Bit 0 of the accumulator write row register upset in one write of a middle K pass
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_ctrl_common as acc  # noqa: E402

SEED = 3130


def build(t):
    acc.run(t, "acc_wr_row", 0, acc.pass_rows(0, 1, 100), tag=0x3130, trigger="acc_write")
