# E4M3 convolutions whose padding bytes in memory all hold the E4M3 NaN
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case, run_case  # noqa: E402

SEED = 1107
E4M3_NAN = 0x7F


def build(t):
    t.setup()
    t.memcfg(latency=80, bp_aw=32, bp_w=32, bp_b=32, bp_ar=32, bp_r=32, seed=1107)
    ch = t.channels

    # 40 channels: the second chunk of every pixel and weight tap is 24 bytes of NaN,
    # and the pad value field holds NaN too, which float jobs ignore
    case = conv_case(t, 8, 9, 40, ch + 2, pad=(1, 1, 1, 1), tile=4, pix_gap=32, line_gap=32,
                     padv=E4M3_NAN, afmt=tm.E4M3, ofmt=tm.BF16, pad_byte=E4M3_NAN, tag=0x1170)
    run_case(t, case)

    # 5 channels, the input resident, K split into runs of one pass
    case = conv_case(t, 7, 7, 5, ch, kernel=(3, 3), pad=(1, 1, 1, 1), tile=7, brun=1,
                     a_where="spm", padv=E4M3_NAN, afmt=tm.E4M3, ofmt=tm.E4M3,
                     pad_byte=E4M3_NAN, tag=0x1171)
    run_case(t, case)

    # the same shape as a GEMM with K = 33
    case = t.gemm_case(64, ch, 33, afmt=tm.E4M3, ofmt=tm.FP32, pad_byte=E4M3_NAN, tile=64,
                       tag=0x1172)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()
