# BF16 and FP16 convolutions with padding, stride and dilation, tensors in DRAM
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case, run_case  # noqa: E402

SEED = 4207


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_aw=64, bp_w=64, bp_b=64, bp_ar=64, bp_r=64, seed=4207)
    ch = t.channels

    # 3x3, padding 1, 24 channels in two chunks, N over two groups, BF16 out; the pad
    # value field is set, and float jobs must pad with +0 all the same
    case = conv_case(t, 9, 10, 24, ch + 6, pad=(1, 1, 1, 1), tile=3, pix_gap=32, line_gap=64,
                     padv=0x55, afmt=tm.BF16, ofmt=tm.BF16, tag=0x4200)
    run_case(t, case)

    # dilation 2 and padding 2, FP16 out saturated with ReLU
    acts = t.sweep_float((9, 10, 16), tm.BF16, -20, 14)
    case = conv_case(t, 9, 10, 16, ch, dilation=(2, 2), pad=(2, 2, 2, 2), tile=4, acts=acts,
                     params=t.float_params(ch, (-40, -30)), afmt=tm.BF16, ofmt=tm.FP16, fsat=1,
                     act=tm.ACT_RELU, tag=0x4201)
    run_case(t, case)

    # stride 2 with uneven padding and dilation in width, K runs of three passes, FP32 out
    case = conv_case(t, 11, 13, 40, ch, stride=(2, 2), dilation=(1, 2), pad=(1, 2, 0, 1), tile=2,
                     brun=3, afmt=tm.BF16, ofmt=tm.FP32, tag=0x4202)
    run_case(t, case)

    # FP16 operands, 3x3 padding 1, E5M2 out with clamp
    case = conv_case(t, 8, 8, 20, ch - 3, pad=(1, 1, 1, 1), tile=8, afmt=tm.FP16, ofmt=tm.E5M2,
                     act=tm.ACT_CLAMP, cmin=-50, cmax=60, tag=0x4203)
    run_case(t, case)
    t.finish()
