# Depthwise convolution operands, placement and descriptors shared by the dwconv* cases
import os
import sys

import numpy as np

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import out_size, place_image  # noqa: E402


def dw_image(t, weights, params):
    """Weight rows of 32 bytes and parameter blocks, group by group. Bytes
    past the taps and every byte of channels beyond N hold garbage."""
    channels, taps = weights.shape
    ch = t.channels
    groups = tm.ceil_div(channels, ch)
    group_bytes = ch * 40
    image = t.garbage(groups * group_bytes)
    for n in range(channels):
        group, lane = divmod(n, ch)
        row = group * group_bytes + 32 * lane
        image[row:row + taps] = tm.encode_int(weights[n], tm.INT8)
        bias, scale, shift = params[n]
        param = group * group_bytes + 32 * ch + 8 * lane
        image[param:param + 4] = np.frombuffer(int(bias & 0xFFFFFFFF).to_bytes(4, "little"),
                                               dtype=np.uint8)
        image[param + 4:param + 6] = np.frombuffer(int(scale).to_bytes(2, "little"),
                                                   dtype=np.uint8)
        image[param + 6] = shift
    return image


def dw_case(t, in_h, in_w, channels, kernel=(3, 3), stride=(1, 1), dilation=(1, 1),
            pad=(0, 0, 0, 0), out=None, tile=1, a_where="dram", b_where="dram", c_where="dram",
            pix_gap=0, line_gap=0, c_line_gap=0, asigned=1, bsigned=1, osigned=1, padv=0,
            ofmt=tm.INT8, act=tm.ACT_NONE, ozp=0, cmin=0, cmax=0, staging=None, params=None,
            acts=None, weights=None, tag=0, fresh=True):
    """pad is (top, left, bottom, right). Resident operands are loaded by COPY
    jobs before the job and a resident output is copied out after it. With
    fresh, the scratchpad is taken as empty."""
    if fresh:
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

    if acts is None:
        acts = t.rand_elems((in_h, in_w, channels), tm.INT8, asigned)
    if weights is None:
        weights = t.rand_elems((channels, taps), tm.INT8, bsigned)
    if params is None:
        params = t.auto_params(channels, taps, tm.INT8, asigned, bsigned, tm.element_bits(ofmt))

    # operands in DRAM
    pixel = tm.chunk_bytes(channels, tm.INT8)
    a_pix = pixel + pix_gap
    a_line = in_w * a_pix + line_gap
    a_dram = place_image(t, acts, a_pix, a_line)
    image = dw_image(t, weights, params)
    b_dram = t.alloc(image.size)
    t.poke(b_dram, image)

    probe = tm.Descriptor(opcode=tm.OP_DWCONV, ofmt=ofmt, in_c=channels, out_c=channels)
    out_pixel = t.engine.out_pixel_bytes(probe)
    c_line = out_w * out_pixel + c_line_gap
    c_dram = t.alloc(out_h * c_line)
    t.poke(c_dram, t.garbage(out_h * c_line))
    pre, post = [], []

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

    d = tm.Descriptor(opcode=tm.OP_DWCONV, tag=tag, afmt=tm.INT8, bfmt=tm.INT8, ofmt=ofmt,
                      asigned=asigned, bsigned=bsigned, osigned=osigned, act=act,
                      in_h=in_h, in_w=in_w, in_c=channels, out_c=channels, out_h=out_h,
                      out_w=out_w, kh=kh, kw=kw, sh=sh, sw=sw, dh=dh, dw=dw, pt=pt, pl=pl,
                      pb=pb, pr=pr, padv=padv, tile=tile, ozp=ozp, cmin=cmin, cmax=cmax)
    for name, (addr, resident) in (("a", a), ("b", b), ("c", c)):
        d.set(name + "_addr", addr)
        d.set(name + "_res", resident)
    d.set("a_pix", a_pix)
    d.set("a_line", a_line)
    d.set("c_pix", c_pix)
    d.set("c_line", c_spm_line)
    t.set_staging(d, staging)
    return {"pre": pre, "job": d, "post": post, "expect": (c_dram, out_h * c_line),
            "acts": acts, "weights": weights, "params": params, "out": out,
            "c_dram": c_dram, "c_line": c_line, "out_pixel": out_pixel}


def direct_sums(case):
    """INT32 sums of a case by plain loops over the formula of the
    specification, to cross-check the model on small cases."""
    d = case["job"]
    acts, weights = case["acts"], case["weights"]
    pad = tm.as_byte(d.padv, d.asigned)
    sums = np.zeros((d.out_h, d.out_w, d.in_c), dtype=np.int64)
    for n in range(d.in_c):
        bias = case["params"][n][0]
        for oh in range(d.out_h):
            for ow in range(d.out_w):
                total = bias
                for kr in range(d.kh):
                    for kc in range(d.kw):
                        ih = oh * d.sh - d.pt + kr * d.dh
                        iw = ow * d.sw - d.pl + kc * d.dw
                        inside = 0 <= ih < d.in_h and 0 <= iw < d.in_w
                        value = int(acts[ih, iw, n]) if inside else pad
                        total += value * int(weights[n, kr * d.kw + kc])
                sums[oh, ow, n] = total
    return tm.wrap32(sums.reshape(d.out_h * d.out_w, d.in_c))


def cross_check(t, case):
    """The model's sums must equal the direct loops."""
    d = case["job"]
    g = t.engine.geometry(d)
    count = g["groups"] * t.channels
    weights = np.zeros((count, d.kh * d.kw), dtype=np.int64)
    weights[:d.in_c] = case["weights"]
    bias = np.zeros(count, dtype=np.int64)
    bias[:d.in_c] = [p[0] for p in case["params"]]
    model = t.engine.dw_sums(d, g, case["acts"], weights, bias)[:, :d.in_c]
    if (model != direct_sums(case)).any():
        raise ValueError("job %#x: the model's depthwise sums differ from the direct loops"
                         % d.tag)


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
