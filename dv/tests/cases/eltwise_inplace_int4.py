# INT4 output written over A: resident, and in DRAM where A's pixel is the padded output pixel
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, run_case  # noqa: E402

SEED = 4500


def build(t):
    t.setup()
    ch = t.channels

    # resident A of two chunks, whose second chunk the output leaves alone
    case = eltwise_case(t, 6, 7, ch + 20, tm.EW_ADD, ofmt=tm.INT4, sa=0x0100, sb=0x0100,
                        za=0x02, zb=0xFE, shift=12, ozp=0x01, a_where="spm", b_where="spm",
                        c_where="over_a", tile=2, tag=0x44B0)
    run_case(t, case)

    # DRAM A of 27 channels: one 32-byte chunk and a 32-byte INT4 output pixel
    case = eltwise_case(t, 6, 7, 27, tm.EW_SUB, ofmt=tm.INT4, osigned=0, sa=0x0100,
                        sb=0x0100, shift=13, ozp=0x08, c_where="over_a", tile=3, tag=0x44B1)
    run_case(t, case)

    # 64 channels in DRAM: A's 64-byte pixel is not the 32-byte output pixel
    case = eltwise_case(t, 2, 3, 64, tm.EW_ADD, ofmt=tm.INT4, c_where="over_a", tile=2,
                        tag=0x44B2)
    if t.engine.check(case["job"]) != tm.CAUSE["SHAPE"]:
        raise ValueError("the model accepts INT4 output over a 64-channel DRAM A")
    t.run_jobs(case["job"])
    t.clear_err()
    t.skip_resume()
    t.finish()
