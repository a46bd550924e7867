"""Random stage rows with their results from the testbench model, one per line."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "dv", "model"))
import tad_fp  # noqa: E402


def element(bits, exponent_bits, mantissa_bits):
    """An element code biased towards zero, infinity, NaN and denormal fields."""
    pick = random.random()
    if pick < 0.1:
        exponent = 0
    elif pick < 0.2:
        exponent = (1 << exponent_bits) - 1
    else:
        exponent = random.randrange(1, 1 << exponent_bits)
    mantissa = 0 if random.random() < 0.1 else random.getrandbits(mantissa_bits)
    sign = random.getrandbits(1)
    return (sign << (bits - 1)) | (exponent << mantissa_bits) | mantissa


def word(fmt):
    exponent_bits, mantissa_bits, _, bits = tad_fp.LAYOUT[fmt]
    value = 0
    for index in range(32 // bits):
        value |= element(bits, exponent_bits, mantissa_bits) << (bits * index)
    return value


def code(fmt, sign, exponent, mantissa):
    """Normal element code of an unbiased exponent, clamped to the normal range."""
    exponent_bits, mantissa_bits, bias, bits = tad_fp.LAYOUT[fmt]
    top = (1 << exponent_bits) - 2 if fmt != tad_fp.E4M3 else (1 << exponent_bits) - 1
    field = min(max(exponent + bias, 1), top)
    if fmt == tad_fp.E4M3 and field == top:
        mantissa = min(mantissa, 6)
    return (sign << (bits - 1)) | (field << mantissa_bits) | mantissa


def product_codes(fmt, exponent):
    """Random operand codes whose product exponent is near the one asked for."""
    exponent_bits, mantissa_bits, bias, _ = tad_fp.LAYOUT[fmt]
    low = max(1 - bias, exponent - (1 << exponent_bits) + bias + 1)
    first = random.randint(low, max(low, min(exponent - 1 + bias, (1 << exponent_bits) - 2 - bias)))
    return (code(fmt, random.getrandbits(1), first, random.getrandbits(mantissa_bits)),
            code(fmt, random.getrandbits(1), exponent - first, random.getrandbits(mantissa_bits)))


def fp32_of(fmt, code_a, code_b, negate):
    """FP32 word of an exact product, or None outside the normal range."""
    _, sign_a, sig_a, exp_a = tad_fp.decode(fmt, code_a)
    _, sign_b, sig_b, exp_b = tad_fp.decode(fmt, code_b)
    size = sig_a * sig_b
    length = size.bit_length()
    exponent = exp_a + exp_b - 2 * tad_fp.LAYOUT[fmt][1] + length - 1
    if not -126 <= exponent <= 127:
        return None
    sign = sign_a ^ sign_b ^ negate
    return (sign << 31) | ((exponent + 127) << 23) | ((size << (24 - length)) & 0x7FFFFF)


def cancelling(fmt):
    """A row in which some terms cancel and another lies far below E, near the window bottom."""
    exponent_bits, mantissa_bits, bias, bits = tad_fp.LAYOUT[fmt]
    reach = 2 * ((1 << exponent_bits) - 2 - bias)
    top = random.randint(-reach // 2, reach // 2)
    far = top - random.randint(40, 140)
    pair = len(tad_fp.elements(fmt, 0))
    codes_a, codes_b = [], []
    acc = None
    if pair == 2 and random.random() < 0.5:
        # The incoming value cancels product 0 and product 1 lies far below
        code_a, code_b = product_codes(fmt, top)
        acc = fp32_of(fmt, code_a, code_b, 1)
        codes_a.append(code_a)
        codes_b.append(code_b)
        code_a, code_b = product_codes(fmt, max(far, -reach))
        codes_a.append(code_a)
        codes_b.append(code_b)
    else:
        # The products cancel in pairs and the incoming value lies far below
        for _ in range(pair // 2):
            code_a, code_b = product_codes(fmt, top)
            codes_a += [code_a, code_a]
            codes_b += [code_b, code_b ^ (1 << (bits - 1))]
        if random.random() < 0.3:
            codes_b[-1] ^= random.getrandbits(mantissa_bits)
    if acc is None:
        acc = (random.getrandbits(1) << 31) | (min(max(far + 127, 1), 254) << 23) | random.getrandbits(23)
    order = list(range(pair))
    random.shuffle(order)
    return (tad_fp.pack(fmt, [codes_a[i] for i in order]), tad_fp.pack(fmt, [codes_b[i] for i in order]),
            acc)


def integer(value, bits, signed):
    if signed and value >> (bits - 1):
        return value - (1 << bits)
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rows", type=int, default=4000)
    args = parser.parse_args()
    random.seed(args.seed)

    # Float rows, the incoming value often near the products or tiny
    for fmt in tad_fp.FLOAT_IN:
        for _ in range(args.rows):
            a_word = word(fmt)
            b_word = word(fmt)
            acc = element(32, 8, 23)
            if random.random() < 0.5:
                acc = (acc & 0x807FFFFF) | (random.randrange(100, 150) << 23)
            elif fmt == tad_fp.BF16 and random.random() < 0.3:
                acc = (acc & 0x807FFFFF) | (random.randrange(0, 40) << 23)
            result, flags = tad_fp.stage(fmt, a_word, b_word, acc)
            print("%x 0 0 %08x %08x %08x %08x %x" % (fmt, a_word, b_word, acc, result, flags))

    # Float rows for the isolated term rule and the window bottom
    for fmt in tad_fp.FLOAT_IN:
        for _ in range(args.rows // 2):
            a_word, b_word, acc = cancelling(fmt)
            result, flags = tad_fp.stage(fmt, a_word, b_word, acc)
            print("%x 0 0 %08x %08x %08x %08x %x" % (fmt, a_word, b_word, acc, result, flags))

    # Integer rows of each signedness pair, wrapped into INT32
    for fmt, bits in ((0, 4), (1, 8)):
        for asigned in (0, 1):
            for bsigned in (0, 1):
                for _ in range(args.rows // 4):
                    a_word = random.getrandbits(32)
                    b_word = random.getrandbits(32)
                    acc = random.getrandbits(32)
                    if random.random() < 0.2:
                        a_word &= random.getrandbits(32)
                    total = 0
                    all_zero = 1
                    for index in range(32 // bits):
                        mask = (1 << bits) - 1
                        x = integer((a_word >> (bits * index)) & mask, bits, asigned)
                        y = integer((b_word >> (bits * index)) & mask, bits, bsigned)
                        total += x * y
                        all_zero &= x * y == 0
                    print("%x %x %x %08x %08x %08x %08x %x" % (fmt, asigned, bsigned, a_word, b_word,
                                                              acc, (acc + total) & 0xFFFFFFFF,
                                                              all_zero))


if __name__ == "__main__":
    main()
