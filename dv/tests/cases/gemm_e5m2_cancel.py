# E5M2 GEMM in which the four products of one stage add up to exactly zero,
# in cancelling pairs or not, while the incoming value lies below the window
import numpy as np

import tad_model as tm
from tad_fp import E5M2, encode, pack, window_case

SEED = 6191

K = 64
ROWS = 20


def weights_of(t, ch):
    """Words of even index hold (b, b, c, c), odd ones (b, b, 2b, d)."""
    weights = np.zeros((ch, K), dtype=np.int64)
    for word in range(K // 4):
        for n in range(ch):
            b = float(2.0 ** t.rng.integers(-6, 7) * t.rng.choice((1, 1.25, 1.5, 1.75)))
            c = float(2.0 ** t.rng.integers(-6, 7) * t.rng.choice((1, 1.25, 1.5, 1.75)))
            row = (b, b, c, c) if word % 2 == 0 else (b, b, 2 * b, c)
            weights[n, 4 * word:4 * word + 4] = [encode(E5M2, x) for x in row]
    return weights


def acts_of(t):
    """Row r < 16 uses word r alone: (x, -x, y, -y) on even words and
    (1.5x, 0.5x, -x, 0) on odd ones, which cancel for every channel. Rows 16
    and up hold random elements in one word, with nothing cancelling."""
    acts = np.zeros((ROWS, K), dtype=np.int64)
    for r in range(16):
        x = float(2.0 ** t.rng.integers(-8, 9))
        y = float(2.0 ** t.rng.integers(-8, 9) * t.rng.choice((1, 1.25, 1.5, 1.75)))
        if r % 2 == 0:
            x *= float(t.rng.choice((1, 1.5)))
            row = (x, -x, y, -y)
        else:
            row = (1.5 * x, 0.5 * x, -x, 0.0)
        if t.rng.random() < 0.5:
            row = tuple(-v for v in row)
        acts[r, 4 * r:4 * r + 4] = [encode(E5M2, v) for v in row]
    acts[16:] = 0
    for r in range(16, ROWS):
        word = int(t.rng.integers(0, K // 4))
        acts[r, 4 * word:4 * word + 4] = t.rand_float((4,), E5M2, (-8, 8), zeros=0)
    return acts


def fitting(ch):
    return (3, ch - 2)


def biases_of(t, ch):
    """Tiny biases with low bits set, which lie below the window of any of
    these stages, except two channels whose bias fits it."""
    biases = []
    for n in range(ch):
        exponent = int(t.rng.integers(-40, -20)) if n in fitting(ch) else \
            int(t.rng.integers(-126, -84))
        mantissa = int(t.rng.integers(0, 1 << 23)) | 1
        biases.append(int(t.rng.integers(0, 2)) << 31 | (exponent + 127) << 23 | mantissa)
    return biases


def build(t):
    t.setup()
    ch = t.channels
    acts = acts_of(t)
    weights = weights_of(t, ch)
    biases = biases_of(t, ch)
    params = [(bias, 0, 0) for bias in biases]
    case = t.gemm_case(ROWS, ch, K, afmt=E5M2, ofmt=tm.FP32, acts=acts, weights=weights,
                       params=params, tile=10, tag=0x6191)
    t.run_jobs(case["job"])

    # the cancelling stages take the bias alone, or whole where it fits
    for r in range(16):
        a_word = pack(E5M2, acts[r, 4 * r:4 * r + 4])
        for n in range(ch):
            kind = window_case(E5M2, a_word, pack(E5M2, weights[n, 4 * r:4 * r + 4]), biases[n])
            if kind != ("whole" if n in fitting(ch) else "isolated"):
                raise ValueError("row %d channel %d: the stage takes its terms %s" % (r, n, kind))

    # the model must return every bias unchanged on the cancelling rows
    c_dram, _ = case["expect"]
    offset = c_dram - tm.DRAM_BASE
    out = np.frombuffer(bytes(t.engine.dram[offset:offset + 16 * ch * 4]), dtype="<u4")
    wrong = np.flatnonzero(out.reshape(16, ch) != np.array(biases, dtype=np.uint32)[None, :])
    if wrong.size:
        r, n = divmod(int(wrong[0]), ch)
        raise ValueError("output (%d, %d): model %08x, bias %08x" % (r, n, out[wrong[0]],
                                                                    biases[n]))
    t.expect(*case["expect"])
    t.finish()
