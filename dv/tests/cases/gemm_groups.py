# N over several channel groups, each channel with its own bias, scale and shift
import tad_model as tm

SEED = 7101


def build(t):
    t.setup()
    ch = t.channels
    n = 3 * ch
    variants = [
        dict(osigned=1),
        dict(osigned=0, asigned=0, bsigned=1),
        dict(osigned=1, act=tm.ACT_RELU, ozp=0xF6),
        dict(osigned=0, act=tm.ACT_RELU, ozp=20, asigned=1, bsigned=0),
        dict(osigned=1, act=tm.ACT_CLAMP, cmin=0xD8, cmax=50, ozp=3),
        dict(osigned=0, act=tm.ACT_CLAMP, cmin=40, cmax=200, ozp=128),
        dict(ofmt=tm.INT32),
        dict(ofmt=tm.INT32, act=tm.ACT_RELU),
        dict(ofmt=tm.INT4, osigned=1, ozp=0xFE),
        dict(afmt=tm.INT4, asigned=1, bsigned=1, ofmt=tm.INT8, osigned=1),
        dict(afmt=tm.INT4, asigned=0, bsigned=1, ofmt=tm.INT4, osigned=0, act=tm.ACT_RELU, ozp=2),
    ]
    for number, variant in enumerate(variants):
        m = 96 if variant.get("afmt") != tm.INT4 else 80
        k = 96 if variant.get("afmt") != tm.INT4 else 192
        case = t.gemm_case(m, n, k, tile=64, tag=0x100 + number, **variant)
        t.run_jobs(case["job"])
        t.expect(*case["expect"])

    # zero and extreme parameters: shift 0, shift above 47, full-scale bias
    params = [(0, 1, 0), (-(1 << 31), 0xFFFF, 63), ((1 << 31) - 1, 0xFFFF, 47), (12345, 0x8000, 48)]
    params = (params * n)[:n]
    case = t.gemm_case(64, n, 64, tile=64, params=params, tag=0x1ff)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()
