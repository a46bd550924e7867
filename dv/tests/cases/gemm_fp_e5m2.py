# E5M2 GEMM over several K passes, E5M2 out with and without saturation
import tad_model as tm

SEED = 3116


def build(t):
    t.setup()
    t.memcfg(latency=150, bp_aw=64, bp_w=64, bp_b=64, bp_ar=64, bp_r=64, seed=316)
    ch = t.channels
    e5m2 = tm.E5M2

    # E5M2 out with and without the saturate bit on the same operands
    acts = t.sweep_float((80, 120), e5m2, -14, 15)
    weights = t.sweep_float((ch + 1, 120), e5m2, -10, 2)
    params = t.float_params(ch + 1, (-40, -30))
    for fsat, tag in ((1, 0x3100), (0, 0x3101)):
        case = t.gemm_case(80, ch + 1, 120, afmt=e5m2, ofmt=e5m2, fsat=fsat, acts=acts,
                           weights=weights, params=params, tile=40, brun=3 if fsat else 0,
                           tag=tag)
        t.run_jobs(case["job"])
        t.expect(*case["expect"])

    # FP16 out with clamp, B resident
    case = t.gemm_case(64, 2 * ch, 64, afmt=e5m2, ofmt=tm.FP16, act=tm.ACT_CLAMP, cmin=-128,
                       cmax=127, b_where="spm", tile=32, tag=0x3102)
    t.run_jobs(*case["pre"], case["job"])
    t.expect(*case["expect"])

    # E4M3 out with ReLU, large sums saturate at 448
    acts = t.sweep_float((56, 96), e5m2, -10, 10)
    case = t.gemm_case(56, ch, 96, afmt=e5m2, ofmt=tm.E4M3, act=tm.ACT_RELU, acts=acts,
                       params=t.float_params(ch, (-30, -20)), tile=56, tag=0x3103)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # FP32 out
    case = t.gemm_case(33, ch, 50, afmt=e5m2, ofmt=tm.FP32, tile=33, tag=0x3104)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()
