# Unsigned INT8 input with zero point 128 as the pad value, padding 1 on every side
import os
import sys

import numpy as np

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case, reference, run_case  # noqa: E402

SEED = 3128


def check_pad_matters(t, case):
    """A pad of zeros must change every border pixel and no inner one, or the
    case cannot tell the pad value from zero."""
    out_h, out_w = case["out"]
    rows, cols = np.meshgrid(np.arange(out_h), np.arange(out_w), indexing="ij")
    edge = ((rows == 0) | (rows == out_h - 1) | (cols == 0) | (cols == out_w - 1)).reshape(-1)
    with_pad = reference(t, case)
    zero_pad = reference(t, case, padv=0)
    if not (with_pad[edge] != zero_pad[edge]).any(axis=1).all():
        raise ValueError("job %#x: a border pixel does not depend on the pad value"
                         % case["job"].tag)
    if (with_pad[~edge] != zero_pad[~edge]).any():
        raise ValueError("job %#x: an inner pixel depends on the pad value" % case["job"].tag)
    return with_pad


def build(t):
    t.setup()
    ch = t.channels

    # random input around the zero point, N over two groups
    case = conv_case(t, 8, 9, 48, ch + 6, pad=(1, 1, 1, 1), tile=4, asigned=0, padv=128,
                     tag=0xd00)
    check_pad_matters(t, case)
    run_case(t, case)

    # input at its zero point everywhere, so corners must equal the centre
    flat = np.full((7, 7, 32), 128, dtype=np.int64)
    case = conv_case(t, 7, 7, 32, ch, pad=(1, 1, 1, 1), tile=7, asigned=0, padv=128,
                     acts=flat, a_where="spm", tag=0xd01)
    values = check_pad_matters(t, case)
    if (values != values[0][None, :]).any():
        raise ValueError("the model gives a nonuniform output for a uniform input")
    run_case(t, case)

    # signed input with a nonzero pad value
    case = conv_case(t, 6, 10, 20, ch - 3, pad=(1, 1, 1, 1), tile=3, asigned=1, padv=0xF6,
                     c_where="spm", tag=0xd02)
    check_pad_matters(t, case)
    run_case(t, case)
    t.finish()
