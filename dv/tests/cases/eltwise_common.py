# Element-wise operands, placement and descriptors shared by the eltwise_* cases
import numpy as np

import tad_model as tm


def place(t, values, pix, line, fill=None):
    """Tensor (h, w, c) of INT8 in DRAM, with garbage (or fill) in every gap."""
    in_h, in_w, in_c = values.shape
    addr = t.alloc(in_h * line)
    if fill is None:
        t.poke(addr, t.garbage(in_h * line))
    else:
        t.poke(addr, np.full(in_h * line, fill, dtype=np.uint8))
    for ih in range(in_h):
        for iw in range(in_w):
            t.poke(addr + ih * line + iw * pix, tm.encode_int(values[ih, iw], tm.INT8))
    return addr


def eltwise_case(t, in_h, in_w, in_c, op, a_where="dram", b_where="dram", c_where="dram",
                 asigned=1, bsigned=1, osigned=1, ofmt=tm.INT8, sa=1, sb=1, za=0, zb=0, shift=0,
                 act=tm.ACT_NONE, ozp=0, cmin=0, cmax=0, tile=None, pix_gap=0, line_gap=0,
                 c_line_gap=0, a_vals=None, b_vals=None, junk=False, staging=None, tag=0):
    """c_where is "dram", "spm" or "over_a" (the output written over A, in A's
    memory and with A's strides). Resident tensors are loaded by one COPY each
    before the job, and a resident output is copied out after it."""
    t.spm_next = 0
    t.stage_low = t.spm_bytes
    if a_vals is None:
        a_vals = t.rand_elems((in_h, in_w, in_c), tm.INT8, asigned)
    if b_vals is None:
        b_vals = t.rand_elems((in_h, in_w, in_c), tm.INT8, bsigned)
    pixel = tm.chunk_bytes(in_c, tm.INT8)

    # A and B share their strides; a resident tensor needs them in 32-byte steps
    pix = pixel + pix_gap
    line = in_w * pix + line_gap
    resident = a_where == "spm" or b_where == "spm"
    if resident and (pix % 32 or line % 32):
        raise ValueError("job %#x: a resident operand needs 32-byte strides" % tag)
    a_dram = place(t, a_vals, pix, line)
    b_dram = place(t, b_vals, pix, line)
    pre, post = [], []
    a = b = None
    if a_where == "spm":
        a_spm = t.spm_alloc(in_h * line)
        pre.append(t.copy((a_dram, 0), (a_spm, 1), in_h * line, tag=tag | 0x8000))
        a = (a_spm, 1)
    else:
        a = (a_dram, 0)
    if b_where == "spm":
        b_spm = t.spm_alloc(in_h * line)
        pre.append(t.copy((b_dram, 0), (b_spm, 1), in_h * line, tag=tag | 0x8001))
        b = (b_spm, 1)
    else:
        b = (b_dram, 0)

    probe = tm.Descriptor(opcode=tm.OP_ELTWISE, ofmt=ofmt, in_c=in_c, in_h=1, in_w=1, tile=1)
    out_pixel = t.engine.geometry(probe)["out_pixel"]
    if c_where == "over_a":
        c, c_pix, c_line = a, pix, line
        if a[1]:
            dump = t.alloc(in_h * line)
            t.poke(dump, t.garbage(in_h * line))
            post.append(t.copy(a, (dump, 0), in_h * line, tag=tag | 0x8002))
            expect = (dump, in_h * line)
        else:
            expect = (a_dram, in_h * line)
    elif c_where == "spm":
        c_pix = out_pixel + 32
        c_line = in_w * c_pix + 32
        c_spm = t.spm_alloc(in_h * c_line)
        c = (c_spm, 1)
        dump_line = in_w * out_pixel
        dump = t.alloc(in_h * dump_line)
        t.poke(dump, t.garbage(in_h * dump_line))
        post.append(t.copy(c, (dump, 0), out_pixel, in_w, in_h, src_line=c_pix,
                           src_plane=c_line, dst_line=out_pixel, dst_plane=dump_line,
                           tag=tag | 0x8002))
        expect = (dump, in_h * dump_line)
    else:
        c_pix = out_pixel
        c_line = in_w * out_pixel + c_line_gap
        c_dram = t.alloc(in_h * c_line)
        t.poke(c_dram, t.garbage(in_h * c_line))
        c = (c_dram, 0)
        expect = (c_dram, in_h * c_line)

    if tile is None:
        tile = max(1, min(in_h, 256 // in_w))
    d = tm.Descriptor(opcode=tm.OP_ELTWISE, tag=tag, afmt=tm.INT8, bfmt=tm.INT8, ofmt=ofmt,
                      asigned=asigned, bsigned=bsigned, osigned=osigned, act=act, ewop=op,
                      in_h=in_h, in_w=in_w, in_c=in_c, tile=tile, ozp=ozp, cmin=cmin,
                      cmax=cmax, ew_sa=sa, ew_sb=sb, ew_za=za, ew_zb=zb, ew_sh=shift)
    if junk:
        # fields that ELTWISE ignores
        for name in ("out_c", "out_h", "out_w", "kh", "kw", "sh", "sw", "dh", "dw", "pt",
                     "pl", "pb", "pr", "padv"):
            d.set(name, int(t.rng.integers(0, 1 << tm.FIELDS[name][1])))
    for name, (addr, res) in (("a", a), ("b", b), ("c", c)):
        d.set(name + "_addr", addr)
        d.set(name + "_res", res)
    d.set("a_pix", pix)
    d.set("a_line", line)
    d.set("c_pix", c_pix)
    d.set("c_line", c_line)
    t.set_staging(d, staging)
    return {"pre": pre, "job": d, "post": post, "expect": expect, "a": a_vals, "b": b_vals}


def unsaturated(case):
    """Output values before saturation and activation, for checking the stimulus."""
    d = case["job"]
    x_a = d.ew_sa * (case["a"] - tm.as_byte(d.ew_za, d.asigned))
    x_b = d.ew_sb * (case["b"] - tm.as_byte(d.ew_zb, d.bsigned))
    r = tm.eltwise_op(d.ewop, x_a, x_b)
    if d.ofmt == tm.INT32:
        return r
    h = min(d.ew_sh, 47)
    rounding = (1 << (h - 1)) if h else 0
    return ((r + rounding) >> h) + tm.as_byte(d.ozp, d.osigned)


def require_saturation(case, low=True, high=True):
    """The stimulus must drive some outputs past each end asked for."""
    d = case["job"]
    lo, hi = tm.int_range(d.ofmt, d.osigned)
    values = unsaturated(case)
    if low and not (values < lo).any():
        raise ValueError("job %#x: no output saturates low" % d.tag)
    if high and not (values > hi).any():
        raise ValueError("job %#x: no output saturates high" % d.tag)
    inside = ((values >= lo) & (values <= hi)).mean()
    if inside < 0.3:
        raise ValueError("job %#x: only %.0f%% of outputs lie inside the range"
                         % (d.tag, 100 * inside))


def run_case(t, case):
    if case["pre"]:
        t.run_jobs(*case["pre"])
    t.run_jobs(case["job"])
    if t.halted:
        raise ValueError("the model rejects job %#x with cause %s"
                         % (case["job"].tag, tm.CAUSES[t.last_cause]))
    if case["post"]:
        t.run_jobs(*case["post"])
    t.expect(*case["expect"])
