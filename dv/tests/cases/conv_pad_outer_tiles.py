# Tiles wholly in the top or bottom padding, with dilation and stride, read only the input tensor
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case  # noqa: E402
from conv_pad_no_foreign_read import fenced_case, restart  # noqa: E402

SEED = 4042


def build(t):
    t.setup()
    ch = t.channels

    # top padding 6: the first two tiles of two rows lie wholly in it
    case = conv_case(t, 2, 3, 32, ch, kernel=(2, 2), pad=(6, 1, 0, 1), tile=2, b_where="spm",
                     padv=0x25, tag=0x4b0)
    fenced_case(t, case)
    restart(t)

    # padding on both sides, two input chunks, tiles of two rows
    case = conv_case(t, 2, 3, 40, ch + 3, kernel=(2, 2), pad=(6, 1, 6, 1), tile=2,
                     b_where="spm", padv=0xE1, tag=0x4b1)
    fenced_case(t, case)
    restart(t)

    # dilation 3 with padding 4: output rows 0 and 6 lie wholly in the padding
    case = conv_case(t, 2, 3, 32, ch, kernel=(2, 2), dilation=(3, 3), pad=(4, 4, 4, 4),
                     tile=1, b_where="spm", padv=0x3C, tag=0x4b2)
    fenced_case(t, case)
    restart(t)

    # stride 2, 3x3 kernel, deep bottom padding, B in DRAM as well
    case = conv_case(t, 2, 3, 32, ch, kernel=(3, 3), stride=(2, 2), pad=(3, 3, 8, 3), tile=1,
                     padv=0x07, tag=0x4b3)
    fenced_case(t, case)
    t.finish()
