# Resident regions with a zero size, inside the scratchpad and across its end
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case  # noqa: E402
from dw_common import dw_case  # noqa: E402
from eltwise_common import eltwise_case  # noqa: E402

SEED = 5120


def variant(base, tag, **fields):
    d = tm.Descriptor(**base.f)
    d.set("tag", tag)
    for name, value in fields.items():
        d.set(name, value)
    return d


def extent(count, stride, last):
    return (count - 1) * stride + last


def build(t):
    t.setup()
    ch = t.channels
    top = t.spm_bytes
    cases = []
    tag = [0x5100]

    def place(base, size, **fields):
        """Two variants of base: the region of size bytes ending exactly at
        the end of the scratchpad, and the same moved up one 32-byte step."""
        addr_field = [name for name in fields if name.endswith("_addr")][0]
        for shift, cause in ((0, "SHAPE"), (32, "RANGE")):
            fields[addr_field] = top - size + shift
            tag[0] += 1
            cases.append((variant(base, tag[0], **fields), cause))

    # GEMM: M of zero leaves one A pixel of 64 bytes and one C pixel of INT32
    gemm = t.gemm_case(8, ch, 64, tile=8, ofmt=tm.INT32, tag=0x5100)["job"]
    g = t.engine.geometry(gemm)
    a_pixel, out_pixel = g["a_pixel"], g["out_pixel"]
    assert a_pixel == 64 and out_pixel >= 64
    place(gemm, a_pixel, in_h=0, a_addr=0, a_res=1, a_pix=a_pixel + 32, a_line=a_pixel + 32)
    place(gemm, out_pixel, in_h=0, c_addr=0, c_res=1, c_pix=out_pixel + 32,
          c_line=out_pixel + 32)

    # CONV and DWCONV: each of the four sizes. The strides have gaps, so a
    # zero taken as minus one step would pull the end back inside.
    conv = conv_case(t, 6, 5, 40, ch, pad=(1, 1, 1, 1), tile=2, tag=0x5110)["job"]
    dw = dw_case(t, 6, 5, ch + 4, pad=(1, 1, 1, 1), tile=2, tag=0x5120)["job"]
    for base in (conv, dw):
        g = t.engine.geometry(base)
        a_pix = g["a_pixel"] + 32
        a_line = base.in_w * a_pix + 32
        c_pix = g["out_pixel"] + 32
        c_line = base.out_w * c_pix + 32
        a = dict(a_addr=0, a_res=1, a_pix=a_pix, a_line=a_line)
        c = dict(c_addr=0, c_res=1, c_pix=c_pix, c_line=c_line)
        tag[0] = base.tag
        place(base, extent(base.in_w, a_pix, g["a_pixel"]), in_h=0, **a)
        place(base, extent(base.in_h, a_line, g["a_pixel"]), in_w=0, **a)
        place(base, extent(base.out_w, c_pix, g["out_pixel"]), out_h=0, **c)
        place(base, extent(base.out_h, c_line, g["out_pixel"]), out_w=0, **c)

    # ELTWISE: A, B and C each with a zero height and a zero width, B with
    # A's strides
    ew = eltwise_case(t, 4, 5, ch + 4, tm.EW_ADD, tile=2, tag=0x5130)["job"]
    g = t.engine.geometry(ew)
    pix = g["a_pixel"] + 32
    line = ew.in_w * pix + 32
    c_pix = g["out_pixel"] + 32
    c_line = ew.in_w * c_pix + 32
    tag[0] = ew.tag
    for side, last, stride_pix, stride_line, fields in (
            ("a", g["a_pixel"], pix, line, dict(a_pix=pix, a_line=line)),
            ("b", g["a_pixel"], pix, line, dict(a_pix=pix, a_line=line)),
            ("c", g["out_pixel"], c_pix, c_line, dict(c_pix=c_pix, c_line=c_line))):
        fields[side + "_addr"] = 0
        fields[side + "_res"] = 1
        place(ew, extent(ew.in_w, stride_pix, last), in_h=0, **fields)
        place(ew, extent(ew.in_h, stride_line, last), in_w=0, **fields)

    # zero channels: an input pixel of no bytes, and no weight bytes in a
    # resident B, whose groups then hold only their parameters
    tag[0] = 0x5150
    step = 64
    place(gemm, step, in_c=0, in_h=2, a_addr=0, a_res=1, a_pix=step, a_line=step)
    place(conv, t.engine.geometry(conv)["groups"] * ch * 8, in_c=0, b_addr=0, b_res=1)
    for side in "ab":
        place(ew, extent(ew.in_h, line, extent(ew.in_w, pix, 0)), in_c=0, a_pix=pix, a_line=line,
              **{side + "_addr": 0, side + "_res": 1})

    # COPY: a zero line count, then a zero plane count, on a resident source
    # and on a resident destination
    dram = t.alloc(4096)
    length, lines, planes = 64, 3, 2
    line_stride, plane_stride = 96, 3 * 96 + 32
    copy = t.copy((dram, 0), (dram + 2048, 0), length, lines, planes, src_line=line_stride,
                  src_plane=plane_stride, dst_line=line_stride, dst_plane=plane_stride, tag=0x5140)
    tag[0] = copy.tag
    for side in "ac":
        place(copy, extent(planes, plane_stride, length), cpy_lines=0,
              **{side + "_addr": 0, side + "_res": 1})
        place(copy, extent(lines, line_stride, length), cpy_planes=0,
              **{side + "_addr": 0, side + "_res": 1})

    for d, cause in cases:
        got = t.engine.check(d)
        assert got == tm.CAUSE[cause], (hex(d.tag), tm.CAUSES[got], cause)

    good = t.gemm_case(16, ch, 64, tile=16, tag=0x5160)
    assert t.engine.check(good["job"]) == 0

    t.submit(*[d for d, _ in cases], good["job"])
    t.doorbell()
    for number, (d, cause) in enumerate(cases):
        t.wait_irq()
        assert t.last_cause == tm.CAUSE[cause], (hex(d.tag), t.last_cause, cause)
        t.check_ring()
        t.clear_err()
        if number % 2:
            t.skip_resume()
        else:
            t.skip()
            t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED)
            t.rd("RING_HEAD", t.head)
            t.resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.expect(*good["expect"])
    t.finish()
