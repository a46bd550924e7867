# E4M3 GEMM over several K passes: E4M3 out saturates with or without the bit
import tad_model as tm

SEED = 2116


def build(t):
    t.setup()
    t.memcfg(latency=100, bp_aw=40, bp_w=40, bp_b=40, bp_ar=40, bp_r=40, seed=216)
    ch = t.channels
    e4m3 = tm.E4M3

    # E4M3 out without the saturate bit, ragged K of four passes, N past one group
    acts = t.sweep_float((96, 100), e4m3, -6, 8)
    weights = t.sweep_float((ch + 3, 100), e4m3, -6, 2)
    params = t.float_params(ch + 3, (-30, -20))
    case = t.gemm_case(96, ch + 3, 100, afmt=e4m3, ofmt=e4m3, acts=acts, weights=weights,
                       params=params, tile=48, tag=0x2100)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # the same operands with the saturate bit, in K runs of one pass
    case = t.gemm_case(96, ch + 3, 100, afmt=e4m3, ofmt=e4m3, fsat=1, acts=acts,
                       weights=weights, params=params, tile=96, brun=1, tag=0x2101)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # BF16 out with ReLU, A and C resident
    case = t.gemm_case(64, 2 * ch - 1, 70, afmt=e4m3, ofmt=tm.BF16, act=tm.ACT_RELU,
                       a_where="spm", c_where="spm", tile=64, tag=0x2102)
    t.run_jobs(*case["pre"], case["job"], *case["post"])
    t.expect(*case["expect"])

    # FP32 out, one chunk exactly
    case = t.gemm_case(40, ch, 32, afmt=e4m3, ofmt=tm.FP32, tile=20, tag=0x2103)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # E5M2 out without saturation: sums past 57344 become infinity
    acts = t.sweep_float((48, 64), e4m3, -6, 8)
    weights = t.rand_float((ch, 64), e4m3, (2, 8))
    case = t.gemm_case(48, ch, 64, afmt=e4m3, ofmt=tm.E5M2, acts=acts, weights=weights,
                       tile=48, tag=0x2104)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()
