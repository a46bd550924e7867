# INT8 3x3 convolutions: stride, dilation, padding, ragged channels, resident and staged tensors
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case, run_case  # noqa: E402

SEED = 2207


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_aw=48, bp_w=48, bp_b=48, bp_ar=48, bp_r=48, seed=2207)
    ch = t.channels

    # stride 1, padding 1, two chunks of 40 channels, N over three groups, all in DRAM
    case = conv_case(t, 10, 9, 40, 2 * ch + 5, pad=(1, 1, 1, 1), tile=3, pix_gap=32,
                     line_gap=64, tag=0xc00)
    run_case(t, case)

    # stride 2 with uneven padding, every tensor resident
    case = conv_case(t, 11, 13, 24, ch + 3, stride=(2, 2), pad=(1, 2, 0, 1), tile=2,
                     a_where="spm", b_where="spm", c_where="spm", pix_gap=32, line_gap=32,
                     asigned=0, tag=0xc01)
    run_case(t, case)

    # dilation 2 with padding 2 on every side, B resident, A and C staged
    case = conv_case(t, 9, 10, 32, ch, dilation=(2, 2), pad=(2, 2, 2, 2), tile=4,
                     b_where="spm", c_line_gap=64, osigned=0, act=tm.ACT_RELU, ozp=12,
                     tag=0xc02)
    run_case(t, case)

    # mixed stride and dilation, three chunks, B loaded once, A resident
    case = conv_case(t, 8, 12, 70, 3 * ch - 1, stride=(2, 1), dilation=(1, 2),
                     pad=(0, 2, 2, 1), tile=2, a_where="spm", staging={"b_all": True},
                     act=tm.ACT_CLAMP, cmin=0xE0, cmax=0x50, tag=0xc03)
    run_case(t, case)

    # K runs of four passes streaming through small B slots, output below the full size
    case = conv_case(t, 9, 9, 64, ch + 1, pad=(1, 1, 1, 1), out=(8, 7), tile=3, brun=4,
                     line_gap=96, bsigned=0, tag=0xc04)
    run_case(t, case)

    # INT32 output, resident C, tile taller than the output
    case = conv_case(t, 6, 7, 16, 5, pad=(1, 0, 1, 0), tile=8, c_where="spm",
                     ofmt=tm.INT32, tag=0xc05)
    run_case(t, case)

    # tiles of 256 pixels, the whole accumulator
    case = conv_case(t, 16, 32, 32, ch, pad=(1, 1, 1, 1), tile=8, a_where="spm", tag=0xc06)
    run_case(t, case)

    t.counter("JOBS", t.jobs_ended, t.jobs_ended)
    t.finish()
