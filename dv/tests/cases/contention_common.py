# A convolution whose A reads all fall on bank pair 0, shared by the spm_contention cases
import os
import sys

import numpy as np

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import place_image, reference  # noqa: E402

# Input pixel (ih, iw) lies at row 576 ih + 9 iw. For ih and iw below 8 the
# row is iw | iw << 3 | ih << 6 | ih << 9, whose four 3-bit groups XOR to
# zero, so every A read of the job falls on bank pair 0. The B loads, B
# reads and write-backs of the 16 groups then wait there behind the A stream
# until they age. With 64 input channels the second chunk of a pixel lies in
# the next row, off pair 0, so every other pass reads pair 0.
A_PIX = 9 * 32
A_LINE = 576 * 32
SIDE = 8
GROUPS = 16

# The grants seen depend on which B slot rows and output rows share pair 0,
# so each round moves them. The B slots lie in the gap after the first input
# line, clear of the second chunk of its last pixel in row 64. The output
# lies in the gap after one of the other lines on the small build, where the
# input spans the whole scratchpad, and above row 8,192 on the large one,
# where rows 4,096 apart share a pair.
def layout(t, number):
    b_stage = (72 + 48 * (number % 8)) * 32
    if t.build == "small":
        return b_stage, (576 * (1 + number % 6) + 64) * 32
    return b_stage, (8192 + 1024 * (number % 4)) * 32


def contention_case(t, tag, number, in_c=32):
    ch = t.channels
    out_c = GROUPS * ch
    acts = t.rand_elems((SIDE, SIDE, in_c), tm.INT8, 1)
    weights = t.rand_elems((out_c, 1, in_c), tm.INT8, 1)
    params = t.auto_params(out_c, in_c, tm.INT8, 1, 1)
    a_dram = place_image(t, acts, in_c, SIDE * in_c)
    image, _ = t.weight_image(weights.reshape(out_c, in_c), params, tm.INT8)
    b_dram = t.alloc(image.size)
    t.poke(b_dram, image)

    d = tm.Descriptor(opcode=tm.OP_CONV, tag=tag, afmt=tm.INT8, bfmt=tm.INT8, ofmt=tm.INT8,
                      asigned=1, bsigned=1, osigned=1, in_h=SIDE, in_w=SIDE, in_c=in_c,
                      out_c=out_c, out_h=SIDE, out_w=SIDE, kh=1, kw=1, sh=1, sw=1, dh=1, dw=1,
                      tile=SIDE)
    out_pixel = t.engine.out_pixel_bytes(d)
    b_stage, c_spm = layout(t, number)
    for name, addr, resident in (("a", 0, 1), ("b", b_dram, 0), ("c", c_spm, 1)):
        d.set(name + "_addr", addr)
        d.set(name + "_res", resident)
    d.set("a_pix", A_PIX)
    d.set("a_line", A_LINE)
    d.set("c_pix", out_pixel)
    d.set("c_line", SIDE * out_pixel)
    t.set_staging(d, {"b_base": b_stage})
    return {"job": d, "a_dram": a_dram, "in_c": in_c, "acts": acts, "weights": weights,
            "params": params, "c_spm": c_spm, "c_bytes": SIDE * SIDE * out_pixel}


def load_input(t, case, tag):
    pixel = case["in_c"]
    t.run_jobs(t.copy((case["a_dram"], 0), (0, 1), pixel, SIDE, SIDE, src_line=pixel,
                      src_plane=SIDE * pixel, dst_line=A_PIX, dst_plane=A_LINE, tag=tag))


def copy_out(t, case, tag):
    """Copies the output to DRAM for the final check, after checking the
    model's own output against the convolution reference."""
    c_bytes = case["c_bytes"]
    c_dram = t.alloc(c_bytes)
    t.poke(c_dram, t.garbage(c_bytes))
    t.run_jobs(t.copy((case["c_spm"], 1), (c_dram, 0), c_bytes, tag=tag))
    want = reference(t, case)
    got = tm.decode_int(t.engine.dram[c_dram - tm.DRAM_BASE:][:c_bytes], tm.INT8, 1,
                        c_bytes).reshape(want.shape)
    if not np.array_equal(got, want):
        raise ValueError("model output differs from the convolution reference")
    t.expect(c_dram, c_bytes)


def check_grants(t, patterns, least, note):
    for pattern in patterns:
        t.act("COVER", 1, pattern, least, note="%s, grants %s" % (note, format(pattern, "04b")))
