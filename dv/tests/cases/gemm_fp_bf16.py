# BF16 GEMM over several K passes into every output width, with wide operand ranges
import tad_model as tm

SEED = 4116


def build(t):
    t.setup()
    t.memcfg(latency=120, bp_aw=32, bp_w=32, bp_b=32, bp_ar=32, bp_r=32, seed=416)
    ch = t.channels
    bf16 = tm.BF16

    # BF16 out, ragged K of seven passes, N past one group, huge and tiny terms
    acts = t.sweep_float((96, 100), bf16, -60, 60, width=6)
    weights = t.rand_float((ch + 5, 100), bf16, (-8, 8), extremes=((-60, -40), (40, 60)))
    case = t.gemm_case(96, ch + 5, 100, afmt=bf16, ofmt=bf16, acts=acts, weights=weights,
                       params=t.float_params(ch + 5, (-20, 20)), tile=48, tag=0x4100)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # FP16 out with saturation, sums from FP16 subnormals to past its range, ReLU
    acts = t.sweep_float((80, 64), bf16, -30, 14)
    case = t.gemm_case(80, ch, 64, afmt=bf16, ofmt=tm.FP16, fsat=1, act=tm.ACT_RELU,
                       acts=acts, params=t.float_params(ch, (-60, -50)), tile=80, tag=0x4101)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # E4M3 out, clamp to -100..100, K runs of two passes, A resident
    acts = t.sweep_float((64, 96), bf16, -16, 8)
    case = t.gemm_case(64, 2 * ch, 96, afmt=bf16, ofmt=tm.E4M3, act=tm.ACT_CLAMP, cmin=-100,
                       cmax=100, acts=acts, params=t.float_params(2 * ch, (-40, -30)),
                       a_where="spm", brun=2, tile=32, tag=0x4102)
    t.run_jobs(*case["pre"], case["job"])
    t.expect(*case["expect"])

    # FP32 out, B and C resident, less than one chunk of K
    case = t.gemm_case(50, 7, 15, afmt=bf16, ofmt=tm.FP32, b_where="spm", c_where="spm",
                       tile=25, tag=0x4103)
    t.run_jobs(*case["pre"], case["job"], *case["post"])
    t.expect(*case["expect"])

    # E5M2 out without saturation, then BF16 out with it on the same operands
    acts = t.sweep_float((40, 48), bf16, -24, 18)
    weights = t.sweep_float((ch, 48), bf16, -3, 3)
    params = t.float_params(ch, (-40, -30))
    for ofmt, fsat, tag in ((tm.E5M2, 0, 0x4104), (bf16, 1, 0x4105)):
        case = t.gemm_case(40, ch, 48, afmt=bf16, ofmt=ofmt, fsat=fsat, acts=acts,
                           weights=weights, params=params, tile=40, tag=tag)
        t.run_jobs(case["job"])
        t.expect(*case["expect"])
    t.finish()
