# The example of the Floating-point stage section: in stage 0 of output (0, 0)
# the bias c = (1 + 2^-5)^2 and the product -c cancel, and the product 2^-100,
# the only term below the window, is the result
import numpy as np

import tad_model as tm

SEED = 6190

C_ROOT, TINY_ROOT = 0x3F84, 0x2680
BIAS = 0x3F882000
EXPECTED = 0x0D800000


def build(t):
    t.setup()
    ch = t.channels
    m, k = 4, 16

    # every element and bias but these is zero
    acts = np.zeros((m, k), dtype=np.int64)
    weights = np.zeros((ch, k), dtype=np.int64)
    acts[0, :2] = (C_ROOT, TINY_ROOT)
    weights[0, :2] = (C_ROOT | 0x8000, TINY_ROOT)
    params = [(BIAS if n == 0 else 0, 0, 0) for n in range(ch)]
    case = t.gemm_case(m, ch, k, afmt=tm.BF16, ofmt=tm.FP32, acts=acts, weights=weights,
                       params=params, tile=m, tag=0x6190)
    t.run_jobs(case["job"])

    # the model must give the word of the example before the testbench checks it
    c_dram, _ = case["expect"]
    offset = c_dram - tm.DRAM_BASE
    word = int.from_bytes(bytes(t.engine.dram[offset:offset + 4]), "little")
    if word != EXPECTED:
        raise ValueError("output (0, 0): model %08x, the example gives %08x" % (word, EXPECTED))
    t.expect(*case["expect"])
    t.finish()
