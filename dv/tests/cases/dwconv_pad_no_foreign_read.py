# Depthwise tiles wholly in the padding read nothing past the input tensor
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_pad_no_foreign_read import fenced_case, restart  # noqa: E402
from dw_common import cross_check, dw_case  # noqa: E402

SEED = 4043


def build(t):
    t.setup()
    ch = t.channels

    # the geometry of conv_pad_no_foreign_read: 2 x 3 input, 2x2 kernel, padding 2, tile 1
    case = dw_case(t, 2, 3, ch, kernel=(2, 2), pad=(2, 2, 2, 2), tile=1, b_where="spm",
                   padv=0x11, tag=0x4c0)
    cross_check(t, case)
    fenced_case(t, case)
    restart(t)

    # bottom padding 15, 15 output rows in tiles of two
    case = dw_case(t, 2, 3, ch, kernel=(2, 2), pad=(0, 2, 15, 2), out=(15, 6), tile=2,
                   b_where="spm", padv=0xF3, tag=0x4c1)
    cross_check(t, case)
    fenced_case(t, case)
    restart(t)

    # top padding 6 and dilation 2, B in DRAM
    case = dw_case(t, 2, 3, ch, kernel=(2, 2), dilation=(2, 2), pad=(6, 2, 4, 2), tile=2,
                   padv=0x5A, tag=0x4c2)
    cross_check(t, case)
    fenced_case(t, case)
    t.finish()
