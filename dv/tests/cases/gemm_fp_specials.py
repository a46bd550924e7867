# Infinite products, conversion overflow and NaN inputs through the top, into every output format
import numpy as np

import tad_model as tm

SEED = 6116

BF16_ONE, BF16_TWO, BF16_INF, BF16_BIG = 0x3F80, 0x4000, 0x7F80, 0x7F00


def bf16_operands(t, ch):
    """Rows: 0 finite with a denormal, 1 one infinite product, 2 a NaN with
    a payload, 3 infinity times zero, 4 infinities of both signs in even
    channels, 5 FP32 overflow in the stage, 6 and 7 sums near +-2^24."""
    k = 32
    acts = t.rand_float((8, k), tm.BF16, (-3, 3), zeros=0)
    acts[0, 5] = 0x0001
    acts[1, 0] = BF16_INF
    acts[2, 17] = 0x7FA1
    acts[3, 1] = BF16_INF
    acts[4, 0] = BF16_INF
    acts[4, 2] = BF16_INF | 0x8000
    acts[5, 3:7] = BF16_BIG
    acts[6] = t.rand_float((k,), tm.BF16, (18, 20), zeros=0) & 0x7FFF
    acts[7] = acts[6] | 0x8000
    weights = t.rand_float((ch, k), tm.BF16, (-3, 3), zeros=0)
    weights[:, 0] = np.where(np.arange(ch) % 2, BF16_ONE | 0x8000, BF16_ONE)
    weights[:, 1] = 0
    weights[:, 2] = BF16_ONE
    weights[:, 3:7] = BF16_TWO
    weights[:, 7:] &= 0x7FFF
    return acts, weights


def build(t):
    t.setup()
    ch = t.channels

    acts, weights = bf16_operands(t, ch)
    params = t.float_params(ch, (-2, 2))
    jobs = [(tm.BF16, 0, tm.ACT_NONE), (tm.BF16, 1, tm.ACT_NONE), (tm.FP16, 0, tm.ACT_NONE),
            (tm.FP16, 1, tm.ACT_NONE), (tm.E4M3, 0, tm.ACT_NONE), (tm.E5M2, 0, tm.ACT_NONE),
            (tm.E5M2, 1, tm.ACT_NONE), (tm.FP32, 0, tm.ACT_NONE), (tm.FP16, 0, tm.ACT_RELU),
            (tm.E4M3, 0, tm.ACT_CLAMP)]
    for number, (ofmt, fsat, act) in enumerate(jobs):
        case = t.gemm_case(8, ch, 32, afmt=tm.BF16, ofmt=ofmt, fsat=fsat, act=act, cmin=-5,
                           cmax=5, acts=acts, weights=weights, params=params, tile=8,
                           tag=0x6100 + number)
        t.run_jobs(case["job"])
        t.expect(*case["expect"])

    # special biases: NaN, +-infinity, an FP32 denormal, -0 and +0; row 0 has only
    # zero products, row 2 a single product of +-2^-140 in the last stage, which
    # flushes to a signed zero (any later stage would make it +0)
    acts = t.rand_float((4, 16), tm.BF16, (-3, 3), zeros=0)
    acts[0] = 0
    acts[2] = 0
    acts[2, 15] = 0x0D80
    tiny = weights[:, :16].copy()
    tiny[:, 15] = np.where(np.arange(ch) % 2, 0xAB80, 0x2B80)
    params = t.float_params(ch, (-2, 2))
    for channel, bias in enumerate((0x7F800001, 0x7F800000, 0xFF800000, 0x00000001,
                                    0x80000000, 0x00000000)):
        params[channel] = (bias,) + params[channel][1:]
    for ofmt, act, tag in ((tm.BF16, tm.ACT_NONE, 0x6113), (tm.E4M3, tm.ACT_RELU, 0x6114)):
        case = t.gemm_case(4, ch, 16, afmt=tm.BF16, ofmt=ofmt, act=act, acts=acts,
                           weights=tiny, params=params, tile=4, tag=tag)
        t.run_jobs(case["job"])
        t.expect(*case["expect"])

    # E5M2 infinity and NaN codes into E4M3, which has neither infinity nor that NaN
    acts = t.rand_float((4, 40), tm.E5M2, (-2, 2), zeros=0)
    acts[1, 0] = 0x7C
    acts[2, 0] = 0xFC
    acts[3, 39] = 0x7D
    case = t.gemm_case(4, ch, 40, afmt=tm.E5M2, ofmt=tm.E4M3, acts=acts, tile=4, tag=0x6110)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # E4M3 codes with exponent 1111 are numbers up to 448, except the NaN 0x7F
    acts = t.rand_float((4, 40), tm.E4M3, (-2, 2), zeros=0)
    acts[1, :7] = np.arange(0x78, 0x7F)
    acts[2, 3] = 0x7F
    acts[3, 3] = 0xFF
    case = t.gemm_case(4, ch, 40, afmt=tm.E4M3, ofmt=tm.E5M2, acts=acts, tile=4, tag=0x6111)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # FP16 infinity and NaN into BF16
    acts = t.rand_float((4, 20), tm.FP16, (-2, 2), zeros=0)
    acts[1, 19] = 0xFC00
    acts[2, 10] = 0x7E01
    acts[3, 0] = 0x7C00
    case = t.gemm_case(4, ch, 20, afmt=tm.FP16, ofmt=tm.BF16, acts=acts, tile=4, tag=0x6112)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()
