# FP16 GEMM with exact cancellation in one stage of each row. Rows 0 to 7
# cancel their two products while a tiny bias lies below the window. Rows 8
# to 15 cancel a product against the bias of the upper channels, and the
# other product, near 2^-28, is then the result. No FP16 product can be cut
# in that case: with the bias no larger than a product, the window reaches
# below 2^-60, and every FP16 product lies on a grid of 2^-48.
import numpy as np

import tad_model as tm
from tad_fp import FP16, encode, fp32_word, pack, value, window_case

SEED = 6192

K = 16
ROWS = 16


def significand(t):
    return float(t.rng.choice((1, 1.25, 1.5, 1.75)))


def smallest_binade(t):
    """A code of 2^-14 times an odd significand."""
    return 0x0401 + 2 * int(t.rng.integers(0, 0x1FF))


def operands(t, ch):
    """Words 0 to 3 hold (b, b) in every channel and words 4 to 7 (w, s) with
    the same w for a channel in each of them, and s about 2^-14 with its low
    bit set."""
    weights = np.zeros((ch, K), dtype=np.int64)
    own = [float(2.0 ** t.rng.integers(0, 11) * significand(t)) for _ in range(ch)]
    for n in range(ch):
        for word in range(4):
            b = float(2.0 ** t.rng.integers(-6, 7) * significand(t))
            weights[n, 2 * word:2 * word + 2] = [encode(FP16, b)] * 2
        for word in range(4, 8):
            weights[n, 2 * word] = encode(FP16, own[n])
            weights[n, 2 * word + 1] = smallest_binade(t)

    # rows 0 to 7 hold (x, -x) in word r % 4, rows 8 to 15 (1, s') in word 4 + r % 4
    acts = np.zeros((ROWS, K), dtype=np.int64)
    for r in range(8):
        word = r % 4
        x = float(2.0 ** t.rng.integers(-6, 7) * significand(t)) * float(t.rng.choice((1, -1)))
        acts[r, 2 * word:2 * word + 2] = (encode(FP16, x), encode(FP16, -x))
    for r in range(8, ROWS):
        word = 4 + r % 4
        acts[r, 2 * word:2 * word + 2] = (encode(FP16, 1.0), smallest_binade(t))
    return acts, weights, own


def word_of(r):
    return r % 4 if r < 8 else 4 + r % 4


def build(t):
    t.setup()
    ch = t.channels
    acts, weights, own = operands(t, ch)

    # lower channels: biases with low bits set far below the products; upper: minus w
    upper = range(ch // 2, ch)
    biases = []
    for n in range(ch):
        if n in upper:
            biases.append(fp32_word(-own[n]))
        else:
            exponent = int(t.rng.integers(-126, -90))
            mantissa = int(t.rng.integers(0, 1 << 23)) | 1
            biases.append(int(t.rng.integers(0, 2)) << 31 | (exponent + 127) << 23 | mantissa)
    params = [(bias, 0, 0) for bias in biases]
    case = t.gemm_case(ROWS, ch, K, afmt=FP16, ofmt=tm.FP32, acts=acts, weights=weights,
                       params=params, tile=8, tag=0x6192)
    t.run_jobs(case["job"])

    # What each cancelling stage must give: the bias, or the small product
    c_dram, _ = case["expect"]
    offset = c_dram - tm.DRAM_BASE
    out = np.frombuffer(bytes(t.engine.dram[offset:offset + ROWS * ch * 4]), dtype="<u4")
    out = out.reshape(ROWS, ch)
    for r in range(ROWS):
        word = word_of(r)
        a_pair = acts[r, 2 * word:2 * word + 2]
        for n in range(ch):
            b_pair = weights[n, 2 * word:2 * word + 2]
            kind = window_case(FP16, pack(FP16, a_pair), pack(FP16, b_pair), biases[n])
            if r < 8:
                want, kinds = biases[n], ("whole",) if n in upper else ("isolated",)
            elif n in upper:
                want = fp32_word(value(FP16, int(a_pair[1])) * value(FP16, int(b_pair[1])))
                kinds = ("whole",)
            else:
                continue
            if kind not in kinds or out[r, n] != want:
                raise ValueError("output (%d, %d): model %08x, wanted %08x, the stage takes its "
                                 "terms %s" % (r, n, out[r, n], want, kind))
    t.expect(*case["expect"])
    t.finish()
