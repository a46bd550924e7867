# Bit 3 of the C line stride held by the descriptor check, upset while a
# BF16 GEMM with its tensors in DRAM runs
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tad_model as tm  # noqa: E402
import unchecked_common  # noqa: E402

SEED = 1771

C_LINE_BIT = 3


# Left alone, the upset moves the stores to unaligned addresses and the job
# ends as a success. The parity of the held check results must end it with
# LOCKSTEP instead, and after a reset the same job runs in full.
def build(t):
    case = t.gemm_case(16, t.channels, 32, afmt=tm.BF16, ofmt=tm.BF16, tile=8, tag=0x1771)
    unchecked_common.run(t, case, "chk_c_line", C_LINE_BIT, rows_before=2, tag=0x1771,
                         causes=["LOCKSTEP"])
