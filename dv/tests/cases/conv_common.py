# Convolution operands, placement and descriptors shared by the conv_* cases
import numpy as np

import tad_model as tm


def out_size(size, pad_lo, pad_hi, kernel, stride, dilation):
    return (size + pad_lo + pad_hi - (kernel - 1) * dilation - 1) // stride + 1


def place_image(t, values, pix, line, fmt=tm.INT8, pad_byte=None):
    """Input (in_h, in_w, in_c) in DRAM with garbage, or pad_byte, in every gap and padding byte."""
    in_h, in_w, in_c = values.shape
    addr = t.alloc(in_h * line)
    if pad_byte is None:
        t.poke(addr, t.garbage(in_h * line))
    else:
        t.poke(addr, np.full(in_h * line, pad_byte, dtype=np.uint8))
    for ih in range(in_h):
        t.put_rows(values[ih], fmt, pix, addr=addr + ih * line, pad_byte=pad_byte)
    return addr


def conv_case(t, in_h, in_w, in_c, out_c, kernel=(3, 3), stride=(1, 1), dilation=(1, 1),
              pad=(0, 0, 0, 0), out=None, tile=1, a_where="dram", b_where="dram",
              c_where="dram", pix_gap=0, line_gap=0, c_line_gap=0, asigned=1, bsigned=1,
              osigned=1, padv=0, ofmt=tm.INT8, act=tm.ACT_NONE, ozp=0, cmin=0, cmax=0,
              brun=0, staging=None, params=None, acts=None, weights=None, tag=0,
              afmt=tm.INT8, fsat=0, pad_byte=None):
    """pad is (top, left, bottom, right). Resident operands are loaded by COPY
    jobs before the convolution and a resident output is copied out after it."""
    # every case starts from an empty scratchpad, since earlier jobs have ended
    t.spm_next = 0
    t.stage_low = t.spm_bytes

    kh, kw = kernel
    sh, sw = stride
    dh, dw = dilation
    pt, pl, pb, pr = pad
    if out is None:
        out = (out_size(in_h, pt, pb, kh, sh, dh), out_size(in_w, pl, pr, kw, sw, dw))
    out_h, out_w = out
    taps = kh * kw

    if afmt in tm.FLOAT_IN:
        if acts is None:
            acts = t.rand_float((in_h, in_w, in_c), afmt, (-3, 3))
        if weights is None:
            weights = t.rand_float((out_c, taps, in_c), afmt, (-3, 3))
        if params is None:
            params = t.float_params(out_c)
    if acts is None:
        acts = t.rand_elems((in_h, in_w, in_c), tm.INT8, asigned)
    if weights is None:
        weights = t.rand_elems((out_c, taps, in_c), tm.INT8, bsigned)
    if params is None:
        params = t.auto_params(out_c, taps * in_c, tm.INT8, asigned, bsigned,
                               tm.element_bits(ofmt))

    # operands in DRAM
    pixel = tm.chunk_bytes(in_c, afmt)
    a_pix = pixel + pix_gap
    a_line = in_w * a_pix + line_gap
    a_dram = place_image(t, acts, a_pix, a_line, afmt, pad_byte)
    image, _ = t.weight_image(weights.reshape(out_c, taps * in_c), params, afmt, kernel=taps,
                              pad_byte=pad_byte)
    b_dram = t.alloc(image.size)
    t.poke(b_dram, image)

    probe = tm.Descriptor(opcode=tm.OP_CONV, ofmt=ofmt, out_c=out_c)
    out_pixel = t.engine.out_pixel_bytes(probe)
    c_line = out_w * out_pixel + c_line_gap
    c_dram = t.alloc(out_h * c_line)
    t.poke(c_dram, t.garbage(out_h * c_line))
    pre, post = [], []

    # resident copies keep their own strides, with a gap where the scratchpad allows one
    if a_where == "spm":
        spm_pix = pixel + (32 if pix_gap else 0)
        spm_line = in_w * spm_pix + (32 if line_gap else 0)
        a_spm = t.spm_alloc(in_h * spm_line)
        pre.append(t.copy((a_dram, 0), (a_spm, 1), pixel, in_w, in_h, src_line=a_pix,
                          src_plane=a_line, dst_line=spm_pix, dst_plane=spm_line))
        a, a_pix, a_line = (a_spm, 1), spm_pix, spm_line
    else:
        a = (a_dram, 0)
    if b_where == "spm":
        b_spm = t.spm_alloc(image.size)
        pre.append(t.copy((b_dram, 0), (b_spm, 1), image.size))
        b = (b_spm, 1)
    else:
        b = (b_dram, 0)
    if c_where == "spm":
        spm_pix = out_pixel + 32
        spm_line = out_w * spm_pix + 32
        c_spm = t.spm_alloc(out_h * spm_line)
        c, c_pix, c_spm_line = (c_spm, 1), spm_pix, spm_line
        post.append(t.copy((c_spm, 1), (c_dram, 0), out_pixel, out_w, out_h, src_line=spm_pix,
                           src_plane=spm_line, dst_line=out_pixel, dst_plane=c_line))
    else:
        c, c_pix, c_spm_line = (c_dram, 0), out_pixel, c_line

    d = tm.Descriptor(opcode=tm.OP_CONV, tag=tag, afmt=afmt, bfmt=afmt, ofmt=ofmt,
                      asigned=asigned, bsigned=bsigned, osigned=osigned, act=act, fsat=fsat,
                      in_h=in_h, in_w=in_w, in_c=in_c, out_c=out_c, out_h=out_h, out_w=out_w,
                      kh=kh, kw=kw, sh=sh, sw=sw, dh=dh, dw=dw, pt=pt, pl=pl, pb=pb, pr=pr,
                      padv=padv, tile=tile, ozp=ozp, cmin=cmin, cmax=cmax, brun=brun)
    for name, (addr, resident) in (("a", a), ("b", b), ("c", c)):
        d.set(name + "_addr", addr)
        d.set(name + "_res", resident)
    d.set("a_pix", a_pix)
    d.set("a_line", a_line)
    d.set("c_pix", c_pix)
    d.set("c_line", c_spm_line)
    t.set_staging(d, staging)
    return {"pre": pre, "job": d, "post": post, "expect": (c_dram, out_h * c_line),
            "acts": acts, "weights": weights, "params": params, "out": out, "c_line": c_line,
            "out_pixel": out_pixel}


def reference(t, case, **changes):
    """Model output values (pixels, channels) of a case's job, with descriptor fields changed."""
    d = tm.Descriptor(**case["job"].f)
    for name, value in changes.items():
        d.set(name, value)
    g = t.engine.geometry(d)
    ch = t.channels
    out_c = case["weights"].shape[0]
    weights = np.zeros((g["groups"] * ch,) + case["weights"].shape[1:], dtype=np.int64)
    weights[:out_c] = case["weights"]
    bias = np.zeros(g["groups"] * ch, dtype=np.int64)
    scale = np.zeros_like(bias)
    shift = np.zeros_like(bias)
    for n, (b, s, h) in enumerate(case["params"]):
        bias[n], scale[n], shift[n] = b, s, h & 0x3F
    sums = tm.wrap32(tm.conv_sums(case["acts"], weights, g, d) + bias[None, :])
    return tm.requantize(sums, scale, shift, d)[:, :out_c]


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
