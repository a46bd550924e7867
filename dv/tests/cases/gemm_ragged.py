# N and K off the row size, masked padding, and K split into several B runs
import tad_model as tm

SEED = 3131


def build(t):
    t.setup()
    ch = t.channels

    # padding bytes of A pixels and B channels hold random data
    case = t.gemm_case(64, ch + 8, 100, tile=64, tag=0x900)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    case = t.gemm_case(40, 5, 33, tile=40, tag=0x901, asigned=0, bsigned=1)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # one pass per B run: a group takes four runs
    case = t.gemm_case(96, 2 * ch + 3, 128, tile=48, brun=1, tag=0x902)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # two passes per run with an odd count of passes, INT4 operands
    case = t.gemm_case(50, ch, 5 * 64 - 6, afmt=tm.INT4, asigned=1, bsigned=0, tile=25, brun=2,
                       tag=0x903)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    # INT32 output of a part group: the pixel holds the whole group
    case = t.gemm_case(40, 5, 33, tile=40, tag=0x904, asigned=0, bsigned=1, ofmt=tm.INT32)
    t.run_jobs(case["job"])
    t.expect(*case["expect"])
    t.finish()
