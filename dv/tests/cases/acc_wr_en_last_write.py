# One accumulator write lost in the last writing K pass, whose words the last pass reads
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import acc_ctrl_common as acc  # noqa: E402

SEED = 3122


def build(t):
    acc.run(t, "acc_wr_en", 0, acc.pass_rows(0, 2, 100), tag=0x3122, trigger="acc_write")
