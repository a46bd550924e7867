# FP16 GEMM over several K passes, FP16 out with and without saturation
import tad_model as tm

SEED = 5116


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_aw=48, bp_w=48, bp_b=48, bp_ar=48, bp_r=48, seed=516)
    ch = t.channels
    fp16 = tm.FP16

    # FP16 out without saturation: overflow gives infinity, tiny sums give subnormals
    acts = t.sweep_float((96, 80), fp16, -14, 15)
    weights = t.sweep_float((ch + 9, 80), fp16, -12, 4)
    params = t.float_params(ch + 9, (-40, -30))
    case = t.gemm_case(96, ch + 9, 80, afmt=fp16, ofmt=fp16, acts=acts, weights=weights,
                       params=params, tile=64, tag=0x5100)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # the same operands saturated, and into FP32
    for ofmt, fsat, tag in ((fp16, 1, 0x5101), (tm.FP32, 0, 0x5102)):
        case = t.gemm_case(96, ch + 9, 80, afmt=fp16, ofmt=ofmt, fsat=fsat, acts=acts,
                           weights=weights, params=params, tile=96, brun=2, tag=tag)
        t.run_jobs(case["job"])
        t.expect(*case["expect"])

    # E5M2 out with saturation and ReLU, B loaded once for two groups
    acts = t.sweep_float((72, 40), fp16, -12, 12)
    case = t.gemm_case(72, 2 * ch, 40, afmt=fp16, ofmt=tm.E5M2, fsat=1, act=tm.ACT_RELU,
                       acts=acts, params=t.float_params(2 * ch, (-3, 3)),
                       staging={"b_all": True}, tile=24, tag=0x5103)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # BF16 out with clamp, every tensor resident
    case = t.gemm_case(48, ch, 33, afmt=fp16, ofmt=tm.BF16, act=tm.ACT_CLAMP, cmin=-3, cmax=90,
                       a_where="spm", b_where="spm", c_where="spm", tile=48, tag=0x5104)
    t.run_jobs(*case["pre"], case["job"], *case["post"])
    t.expect(*case["expect"])
    t.finish()
