# A corrected word in every A and weight row of a job: all of them are written back
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case  # noqa: E402
from ecc_ce_row_writeback import read_out  # noqa: E402
from ecc_ce_two_ports import flipped_job  # noqa: E402

SEED = 4053


def build(t):
    t.setup()
    ch = t.channels

    # Nine passes over one tile: the weight rows of a pass are read once, while
    # the A rows of the pass before it stream
    case = conv_case(t, 10, 10, 32, ch, pad=(1, 1, 1, 1), tile=10, a_where="spm",
                     b_where="spm", tag=0x4e0)
    t.run_jobs(*case["pre"])
    d = case["job"]
    a_rows = [d.a_addr + 32 * n for n in range(100)]
    b_rows = [d.b_addr + 32 * n for n in range(9 * ch)]
    flipped_job(t, case, a_rows, b_rows, 0x4e1)
    read_out(t, [(d.a_addr, 32 * len(a_rows)), (d.b_addr, 32 * len(b_rows))], 0x4e2)

    # One pass in tiles of 32 rows: every A row is read once, while weights
    # are read again for each tile
    case = t.gemm_case(128, ch, 32, a_where="spm", b_where="spm", tile=32, tag=0x4e8)
    t.run_jobs(*case["pre"])
    d = case["job"]
    a_rows = [d.a_addr + 32 * n for n in range(128)]
    b_rows = [d.b_addr + 32 * n for n in range(ch)]
    flipped_job(t, case, a_rows, b_rows, 0x4e9)
    read_out(t, [(d.a_addr, 32 * len(a_rows)), (d.b_addr, 32 * len(b_rows))], 0x4ea)
    t.finish()
