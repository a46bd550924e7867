# INT8 depthwise convolutions: stride, dilation, padding with a pad value, ragged channels,
# every output format, resident and staged tensors
import os
import sys

import numpy as np

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dw_common import cross_check, dw_case, run_case  # noqa: E402

SEED = 3303


def check_pad_matters(t, case):
    """A zero pad must change some border sum, or the case cannot tell the
    pad value from zero."""
    d = case["job"]
    g = t.engine.geometry(d)
    count = g["groups"] * t.channels
    weights = np.zeros((count, d.kh * d.kw), dtype=np.int64)
    weights[:d.in_c] = case["weights"]
    bias = np.zeros(count, dtype=np.int64)
    zero = tm.Descriptor(**d.f)
    zero.set("padv", 0)
    with_pad = t.engine.dw_sums(d, g, case["acts"], weights, bias)
    without = t.engine.dw_sums(zero, g, case["acts"], weights, bias)
    if not (with_pad != without).any():
        raise ValueError("job %#x does not depend on its pad value" % d.tag)


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_aw=48, bp_w=48, bp_b=48, bp_ar=48, bp_r=48, seed=33)
    ch = t.channels

    # stride 1, padding 1 with a negative pad value, one group and a part, all in DRAM
    case = dw_case(t, 10, 9, ch + 8, pad=(1, 1, 1, 1), padv=0xF6, tile=3, pix_gap=32,
                   line_gap=64, tag=0xd300)
    cross_check(t, case)
    check_pad_matters(t, case)
    run_case(t, case)

    # stride 2 with uneven padding, unsigned input padded with its zero point,
    # every tensor resident, ReLU above an unsigned output zero point
    case = dw_case(t, 11, 13, 2 * ch + 5, stride=(2, 2), pad=(1, 2, 0, 1), asigned=0,
                   padv=128, tile=2, a_where="spm", b_where="spm", c_where="spm", pix_gap=32,
                   line_gap=32, osigned=0, act=tm.ACT_RELU, ozp=12, tag=0xd301)
    cross_check(t, case)
    check_pad_matters(t, case)
    run_case(t, case)

    # dilation 2 with padding 2, INT4 output clamped to [-5, 6], B resident
    case = dw_case(t, 9, 10, ch, dilation=(2, 2), pad=(2, 2, 2, 2), padv=0x21, tile=4,
                   b_where="spm", ofmt=tm.INT4, act=tm.ACT_CLAMP, cmin=0xFB, cmax=6,
                   c_line_gap=64, tag=0xd302)
    cross_check(t, case)
    run_case(t, case)

    # INT32 output with ReLU, unsigned weights and biases near the INT32
    # limits, so that sums wrap; resident C and a tile taller than the output
    channels = ch - 3
    params = [(int(b), 1, 0) for b in
              t.rng.integers(0x7FFF0000, 0x80000000, channels) * np.where(
                  np.arange(channels) % 2, 1, -1)]
    case = dw_case(t, 6, 7, channels, pad=(1, 0, 1, 0), tile=8, c_where="spm", bsigned=0,
                   ofmt=tm.INT32, act=tm.ACT_RELU, params=params, tag=0xd303)
    cross_check(t, case)
    run_case(t, case)

    # the largest kernel (4 x 8, 32 taps) with stride 1 x 2, unsigned output
    # with a zero point and clamp, B loaded once for the job
    case = dw_case(t, 8, 20, ch + 1, kernel=(4, 8), stride=(1, 2), pad=(1, 3, 2, 4), padv=0x05,
                   tile=3, osigned=0, ozp=100, act=tm.ACT_CLAMP, cmin=40, cmax=200,
                   staging={"b_all": True}, tag=0xd304)
    cross_check(t, case)
    run_case(t, case)

    # two jobs in one ring: unsigned input and weights, signed INT8 output,
    # A resident and C staged, then the same layer with C resident
    first = dw_case(t, 12, 12, 2 * ch, pad=(1, 1, 1, 1), asigned=0, bsigned=0, padv=0x80,
                    tile=5, a_where="spm", tag=0xd305)
    cross_check(t, first)
    second = dw_case(t, 12, 12, 2 * ch, pad=(1, 1, 1, 1), asigned=0, bsigned=0, padv=0x80,
                     tile=5, a_where="spm", c_where="spm", acts=first["acts"], tag=0xd306,
                     fresh=False)
    t.run_jobs(*first["pre"], *second["pre"])
    t.run_jobs(first["job"], second["job"])
    if t.halted:
        raise ValueError("the model rejects a job of the pair: %s" % tm.CAUSES[t.last_cause])
    t.run_jobs(*second["post"])
    t.expect(*first["expect"])
    t.expect(*second["expect"])

    t.counter("JOBS", t.jobs_ended, t.jobs_ended)
    t.check_alarms()
    t.finish()
