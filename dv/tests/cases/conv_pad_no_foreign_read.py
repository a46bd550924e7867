# Tiles wholly in the bottom padding read nothing past the input tensor
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case  # noqa: E402

SEED = 4041


def copy_source(d):
    return (d.a_addr, (d.cpy_planes - 1) * d.a_line + (d.cpy_lines - 1) * d.a_pix + d.cpy_len)


def fenced_case(t, case):
    """Loads the resident operands, then runs the job with only the ring and
    its input tensors readable, so that a read of any other address fails
    the job with DECERR and the testbench reports it."""
    d = case["job"]
    g = t.engine.geometry(d)
    if case["pre"]:
        t.read_windows(*[copy_source(pre) for pre in case["pre"]])
        t.run_jobs(*case["pre"])
    a_size = (g["in_h"] - 1) * d.a_line + (g["in_w"] - 1) * d.a_pix + g["a_pixel"]
    inputs = [(d.a_addr, a_size)]
    if not d.b_res:
        inputs.append((d.b_addr, g["groups"] * g["group_bytes"]))
    t.read_windows(*inputs)

    # a short wait, so that a job that fails leaves time for the next cases
    t.submit(d)
    t.doorbell()
    t.wait_irq(timeout=40000)
    t.check_ring()
    if t.halted:
        raise ValueError("the model fails job %#x with cause %s"
                         % (d.tag, tm.CAUSES[t.last_cause]))
    t.read_windows()
    t.expect(*case["expect"])


def restart(t):
    """A reset between cases, so that a case that fails leaves the next one
    to run on a clean engine."""
    t.reset()
    t.setup(check_id=False)


def build(t):
    t.setup()
    ch = t.channels

    # 2 x 3 input of one chunk, 2x2 kernel, padding 2: output rows 0 and 4 read only padding
    case = conv_case(t, 2, 3, 32, ch, kernel=(2, 2), pad=(2, 2, 2, 2), tile=1,
                     b_where="spm", padv=0x11, tag=0x4a0)
    if case["out"] != (5, 6):
        raise ValueError("output %s, expected 5 x 6" % (case["out"],))
    fenced_case(t, case)
    restart(t)

    # bottom padding 15, 15 output rows in tiles of two
    case = conv_case(t, 2, 3, 32, ch, kernel=(2, 2), pad=(0, 2, 15, 2), out=(15, 6), tile=2,
                     b_where="spm", padv=0xF3, tag=0x4a1)
    fenced_case(t, case)
    t.finish()
