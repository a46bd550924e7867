# Integer rows whose stage words look like float zeros, infinities and NaNs
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case, run_case  # noqa: E402

SEED = 1180

# INT32 bias words that read as +inf, a quiet NaN, -inf and a signalling NaN in FP32
FLOAT_LOOKING = [0x7F800000, 0x7FC00000, 0xFF800000, 0x7F800001]


def signed32(word):
    return word - (1 << 32) if word & 0x80000000 else word


def build(t):
    t.setup()
    ch = t.channels

    # Pass 0 of every border pixel reads padding, so stage 0 sums to the bias
    # alone with all its products zero. The bias is never zero here.
    params = t.auto_params(ch, 9 * 32, tm.INT8, 1, 1, 8)
    params = [(bias or 7, scale, shift) for bias, scale, shift in params]
    case = conv_case(t, 5, 6, 32, ch, pad=(1, 1, 1, 1), padv=0, tile=5, params=params,
                     tag=0x1180)
    run_case(t, case)

    # INT32 output: the first rows have all-zero A, so each stage passes the
    # bias word on unchanged and the output is that word
    m, k = 24, 64
    acts = t.rand_elems((m, k), tm.INT8, 1)
    acts[:8] = 0
    params = [(signed32(word), 1, 0) for word in FLOAT_LOOKING]
    params += [(int(t.rng.integers(-1 << 20, 1 << 20)), 1, 0) for _ in range(ch - len(params))]
    case = t.gemm_case(m, ch, k, ofmt=tm.INT32, acts=acts, params=params, tile=m, tag=0x1181)
    t.clear_counters()
    t.run_jobs(case["job"])
    t.expect(*case["expect"])

    t.counter("TRANSPORT", 0, 0)
    t.counter("RESIDUE", 0, 0)
    t.check_alarms()
    t.finish()
