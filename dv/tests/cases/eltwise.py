# Every element-wise operation, signedness, output format and activation, resident,
# in DRAM behind latency and backpressure, and written over A
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case, require_saturation, run_case  # noqa: E402

SEED = 4404


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_aw=64, bp_w=64, bp_b=64, bp_ar=64, bp_r=64, seed=44)
    ch = t.channels
    jobs = []

    # add: signed, nonzero zero points and scales, rounding shift, two groups
    case = eltwise_case(t, 6, 10, ch + 5, tm.EW_ADD, sa=300, sb=700, za=0xFD, zb=5, shift=9,
                        ozp=0xFC, tile=2, tag=0x4400)
    require_saturation(case)
    jobs.append(case)

    # subtract: unsigned A, signed B, unsigned output, no shift, strides with gaps
    case = eltwise_case(t, 9, 7, 20, tm.EW_SUB, asigned=0, bsigned=1, osigned=0, za=128,
                        zb=0, ozp=128, tile=3, pix_gap=16, line_gap=48, c_line_gap=32,
                        tag=0x4401)
    require_saturation(case)
    jobs.append(case)

    # multiply to INT32 with products that wrap, and the fields ELTWISE ignores set
    case = eltwise_case(t, 5, 8, 2 * ch, tm.EW_MUL, asigned=1, bsigned=0, ofmt=tm.INT32,
                        sa=0x1234, sb=0xFFFF, za=7, zb=200, shift=5, junk=True, tile=5,
                        tag=0x4402)
    jobs.append(case)

    # multiply to INT32 with ReLU: A resident, C resident
    case = eltwise_case(t, 4, 9, ch - 3, tm.EW_MUL, ofmt=tm.INT32, act=tm.ACT_RELU, sa=3,
                        sb=0x8001, za=0x80, zb=0x7F, a_where="spm", c_where="spm", tile=2,
                        tag=0x4403)
    jobs.append(case)

    # maximum to signed INT4 with ReLU about a negative zero point
    case = eltwise_case(t, 7, 6, ch + 11, tm.EW_MAX, ofmt=tm.INT4, osigned=1, act=tm.ACT_RELU,
                        sa=200, sb=90, za=0x10, zb=0xF0, shift=10, ozp=0xFE, tile=4,
                        tag=0x4404)
    require_saturation(case, low=False)
    jobs.append(case)

    # minimum to unsigned INT4 with clamp: B resident, output resident
    case = eltwise_case(t, 6, 6, 2 * ch + 1, tm.EW_MIN, asigned=0, bsigned=0, osigned=0,
                        ofmt=tm.INT4, act=tm.ACT_CLAMP, cmin=2, cmax=12, sa=5, sb=3, za=100,
                        zb=60, shift=5, ozp=8, b_where="spm", c_where="spm", tile=3,
                        tag=0x4405)
    require_saturation(case)
    jobs.append(case)

    # add with clamp to signed INT8, every tensor resident
    case = eltwise_case(t, 8, 8, ch, tm.EW_ADD, act=tm.ACT_CLAMP, cmin=0xD8, cmax=50, sa=40,
                        sb=0x0101, za=0xEC, zb=0x0A, shift=8, ozp=3, a_where="spm",
                        b_where="spm", c_where="spm", tile=4, tag=0x4406)
    require_saturation(case)
    jobs.append(case)

    # maximum to unsigned INT8 with ReLU, signed inputs, one pixel wide, no shift
    case = eltwise_case(t, 40, 1, 3, tm.EW_MAX, osigned=0, act=tm.ACT_RELU, ozp=20, sa=2,
                        sb=1, za=0xFF, zb=0x01, shift=0, tile=16, tag=0x4407)
    require_saturation(case)
    jobs.append(case)

    # a shift field above 47 acts as 47 (as a 6-bit field it would be 8)
    case = eltwise_case(t, 4, 8, ch + 1, tm.EW_SUB, sa=0xFFFF, sb=0xFFFF, za=0x7F, zb=0x80,
                        shift=200, ozp=0x11, tile=4, tag=0x4408)
    jobs.append(case)

    # output over A: resident, then in DRAM
    case = eltwise_case(t, 6, 8, ch + 7, tm.EW_SUB, sa=0x0300, sb=0x0280, za=0x02, zb=0xFE,
                        shift=9, ozp=0xFF, a_where="spm", b_where="spm", c_where="over_a",
                        tile=2, tag=0x4409)
    require_saturation(case)
    jobs.append(case)
    case = eltwise_case(t, 7, 9, 2 * ch, tm.EW_ADD, asigned=0, bsigned=0, osigned=0,
                        sa=0x00C0, sb=0x0140, za=0x80, zb=0x40, shift=8, ozp=0x80,
                        c_where="over_a", tile=3, tag=0x440A)
    require_saturation(case)
    jobs.append(case)

    # INT4 output over a resident A, whose bytes past the output pixel stay
    case = eltwise_case(t, 5, 6, ch + 3, tm.EW_MUL, ofmt=tm.INT4, osigned=1, sa=0x10,
                        sb=0x20, za=0, zb=0xFF, shift=18, a_where="spm", c_where="over_a",
                        tile=5, tag=0x440B)
    require_saturation(case)
    jobs.append(case)

    for case in jobs:
        run_case(t, case)
    t.check_alarms()
    t.finish()
