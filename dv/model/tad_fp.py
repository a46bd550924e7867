"""Float reference of one array stage, and the element format conversions."""

import math
from fractions import Fraction
from functools import lru_cache

import ml_dtypes
import numpy as np
import softfloatpy

E4M3, E5M2, BF16, FP16, FP32 = 2, 3, 4, 5, 7
FLOAT_IN = (E4M3, E5M2, BF16, FP16)
NAMES = {E4M3: "E4M3", E5M2: "E5M2", BF16: "BF16", FP16: "FP16", FP32: "FP32"}

# Exponent bits, mantissa bits, bias and width of each element format
LAYOUT = {
    E4M3: (4, 3, 7, 8),
    E5M2: (5, 2, 15, 8),
    BF16: (8, 7, 127, 16),
    FP16: (5, 10, 15, 16),
    FP32: (8, 23, 127, 32),
}
DTYPE = {
    E4M3: ml_dtypes.float8_e4m3fn,
    E5M2: ml_dtypes.float8_e5m2,
    BF16: ml_dtypes.bfloat16,
    FP16: np.float16,
    FP32: np.float32,
}
STORAGE = {8: np.uint8, 16: np.uint16, 32: np.uint32}

# Largest finite, infinity and canonical NaN codes; E4M3 has no infinity
LARGEST = {BF16: 0x7F7F, FP16: 0x7BFF, E4M3: 0x7E, E5M2: 0x7B, FP32: 0x7F7FFFFF}
INFINITY = {BF16: 0x7F80, FP16: 0x7C00, E4M3: None, E5M2: 0x7C, FP32: 0x7F800000}
QNAN = {BF16: 0x7FC0, FP16: 0x7E00, E4M3: 0x7F, E5M2: 0x7E, FP32: 0x7FC00000}

FP32_QNAN = 0x7FC00000
FP32_INF = 0x7F800000
MIN_NORMAL = 0x00800000
FLAG_ZERO, FLAG_INF, FLAG_NAN = 1, 2, 4

# Alignment window: bit positions E + 4 down to E - 92
WINDOW_TOP = 4
WINDOW_BOTTOM = -92
WINDOW = WINDOW_TOP - WINDOW_BOTTOM + 1

softfloatpy.set_rounding_mode(softfloatpy.RoundingMode.NEAR_EVEN)


def width(fmt):
    return LAYOUT[fmt][3]


def elements(fmt, word):
    """Element codes of a 32-bit word, element 0 in the low bits."""
    bits = width(fmt)
    mask = (1 << bits) - 1
    return [(word >> (bits * i)) & mask for i in range(32 // bits)]


def pack(fmt, codes):
    bits = width(fmt)
    word = 0
    for i, code in enumerate(codes):
        word |= (code & ((1 << bits) - 1)) << (bits * i)
    return word


# Field decode, used by the stage model
@lru_cache(maxsize=None)
def decode(fmt, code):
    """(kind, sign, significand, exponent) with value significand x 2^(exponent - mantissa bits).

    Kind is "zero", "normal", "inf" or "nan"; denormals decode as zero.
    """
    exp_bits, man_bits, bias, bits = LAYOUT[fmt]
    sign = (code >> (bits - 1)) & 1
    field = (code >> man_bits) & ((1 << exp_bits) - 1)
    mantissa = code & ((1 << man_bits) - 1)
    top = (1 << exp_bits) - 1
    if field == 0:
        return "zero", sign, 0, 0
    if fmt == E4M3:
        if field == top and mantissa == (1 << man_bits) - 1:
            return "nan", sign, 0, 0
    elif field == top:
        return ("inf" if mantissa == 0 else "nan"), sign, 0, 0
    return "normal", sign, mantissa | (1 << man_bits), field - bias


def flags_of(word):
    magnitude = word & 0x7FFFFFFF
    if magnitude > FP32_INF:
        return FLAG_NAN
    if magnitude == FP32_INF:
        return FLAG_INF
    return FLAG_ZERO if magnitude == 0 else 0


def special(kinds_a, kinds_b, acc_kind, signs_a, signs_b, acc_sign):
    """Result word of the NaN and infinity rules, or None for a finite sum."""
    if "nan" in kinds_a or "nan" in kinds_b or acc_kind == "nan":
        return FP32_QNAN
    infinite_signs = set()
    for ka, kb, sa, sb in zip(kinds_a, kinds_b, signs_a, signs_b):
        if "inf" in (ka, kb):
            if "zero" in (ka, kb):
                return FP32_QNAN
            infinite_signs.add(sa ^ sb)
    if acc_kind == "inf":
        infinite_signs.add(acc_sign)
    if len(infinite_signs) == 2:
        return FP32_QNAN
    if infinite_signs:
        return FP32_INF | (infinite_signs.pop() << 31)
    return None


def round_fp32(total, scale):
    """Rounds total x 2^scale (total a signed integer) once to nearest even.

    The exponent is unbounded while rounding; a rounded result below the
    normal range is then flushed to a zero of the sum's sign.
    """
    if total == 0:
        return 0
    sign = 1 if total < 0 else 0
    magnitude = abs(total)
    length = magnitude.bit_length()
    if length > 24:
        shift = length - 24
        kept = magnitude >> shift
        rest = magnitude & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
        if kept == 1 << 24:
            kept >>= 1
            length += 1
    else:
        kept = magnitude << (24 - length)
    exponent = length - 1 + scale
    if exponent > 127:
        return FP32_INF | (sign << 31)
    if exponent < -126:
        return sign << 31
    return (sign << 31) | ((exponent + 127) << 23) | (kept & 0x7FFFFF)


def terms(fmt, a_word, b_word, acc_word):
    """Finite nonzero terms as (sign, significand, lsb exponent, term exponent)."""
    _, man_bits, _, _ = LAYOUT[fmt]
    found = []
    for code_a, code_b in zip(elements(fmt, a_word), elements(fmt, b_word)):
        kind_a, sign_a, sig_a, exp_a = decode(fmt, code_a)
        kind_b, sign_b, sig_b, exp_b = decode(fmt, code_b)
        if kind_a == "normal" and kind_b == "normal":
            found.append((sign_a ^ sign_b, sig_a * sig_b, exp_a + exp_b - 2 * man_bits,
                          exp_a + exp_b))
    kind_c, sign_c, sig_c, exp_c = decode(FP32, acc_word)
    if kind_c == "normal":
        found.append((sign_c, sig_c, exp_c - 23, exp_c))
    return found


def window_terms(found):
    """Terms aligned to the window as (sign, magnitude, cut), in units of its bottom bit."""
    top = max(t[3] for t in found)
    bottom = top + WINDOW_BOTTOM
    aligned = []
    for sign, significand, lsb, _ in found:
        shift = lsb - bottom
        if shift >= 0:
            aligned.append((sign, significand << shift, False))
        else:
            dropped = significand & ((1 << -shift) - 1) != 0
            aligned.append((sign, (significand >> -shift) | dropped, dropped))
    return aligned, bottom


def window_sum(found):
    """(total, scale, kind) of finite terms: the window sum, or the cut term
    alone under the isolated term rule; kind is "whole", "cut" or "isolated"."""
    aligned, bottom = window_terms(found)
    signed = [-magnitude if sign else magnitude for sign, magnitude, _ in aligned]
    total = sum(signed)
    assert abs(total) < 1 << WINDOW
    cut = [index for index, term in enumerate(aligned) if term[2]]
    if len(cut) == 1 and total == signed[cut[0]]:
        sign, significand, lsb, _ = found[cut[0]]
        return (-significand if sign else significand), lsb, "isolated"
    return total, bottom, ("cut" if cut else "whole")


def special_word(fmt, a_word, b_word, acc_word):
    decoded_a = [decode(fmt, c) for c in elements(fmt, a_word)]
    decoded_b = [decode(fmt, c) for c in elements(fmt, b_word)]
    acc_kind, acc_sign, _, _ = decode(FP32, acc_word)
    return special([d[0] for d in decoded_a], [d[0] for d in decoded_b], acc_kind,
                   [d[1] for d in decoded_a], [d[1] for d in decoded_b], acc_sign)


@lru_cache(maxsize=None)
def stage(fmt, a_word, b_word, acc_word):
    """(sum word, flags) of one stage, bit-exact to the specified algorithm."""
    result = special_word(fmt, a_word, b_word, acc_word)
    if result is None:
        found = terms(fmt, a_word, b_word, acc_word)
        result = round_fp32(*window_sum(found)[:2]) if found else 0
    return result, flags_of(result)


def window_case(fmt, a_word, b_word, acc_word):
    """How the stage takes its terms: "special", "zero" (no finite term),
    "whole" (none cut), "cut" or "isolated"."""
    if special_word(fmt, a_word, b_word, acc_word) is not None:
        return "special"
    found = terms(fmt, a_word, b_word, acc_word)
    return window_sum(found)[2] if found else "zero"


# Values through ml_dtypes, used by the exact sum
@lru_cache(maxsize=None)
def value(fmt, code):
    """Exact value of an element code as a Python float (NaN and infinities kept)."""
    bits = width(fmt)
    raw = np.array([code], dtype=STORAGE[bits]).view(DTYPE[fmt])[0]
    return float(raw)


@lru_cache(maxsize=None)
def flushed(fmt, code):
    """Value with denormals taken as zero."""
    number = value(fmt, code)
    bias = LAYOUT[fmt][2]
    if math.isfinite(number) and abs(number) < 2.0 ** (1 - bias):
        return 0.0
    return number


@lru_cache(maxsize=None)
def exact_terms(fmt, a_word, b_word, acc_word):
    """Products and incoming value as floats after the flush."""
    products = tuple((flushed(fmt, x), flushed(fmt, y))
                     for x, y in zip(elements(fmt, a_word), elements(fmt, b_word)))
    return products, flushed(FP32, acc_word)


def exact_special(products, acc):
    if any(math.isnan(x) or math.isnan(y) for x, y in products) or math.isnan(acc):
        return FP32_QNAN
    signs = set()
    for x, y in products:
        if math.isinf(x) or math.isinf(y):
            if x == 0.0 or y == 0.0:
                return FP32_QNAN
            signs.add((math.copysign(1.0, x) < 0) != (math.copysign(1.0, y) < 0))
    if math.isinf(acc):
        signs.add(acc < 0)
    if len(signs) == 2:
        return FP32_QNAN
    if signs:
        return FP32_INF | (int(signs.pop()) << 31)
    return None


def dyadic(number):
    """(odd integer, exponent) of a finite float; the products of two
    elements are exact in a Python float."""
    numerator, denominator = number.as_integer_ratio()
    if denominator > 1:
        return numerator, 1 - denominator.bit_length()
    if numerator == 0:
        return 0, 0
    shift = (numerator & -numerator).bit_length() - 1
    return numerator >> shift, shift


@lru_cache(maxsize=None)
def exact_sum(fmt, a_word, b_word, acc_word):
    """Rational sum of the flushed terms, or None when a special rule applies."""
    products, acc = exact_terms(fmt, a_word, b_word, acc_word)
    if exact_special(products, acc) is not None:
        return None
    values = [dyadic(x * y) for x, y in products] + [dyadic(acc)]
    scale = min(exponent for _, exponent in values)
    return Fraction(sum(odd << (exponent - scale) for odd, exponent in values)) * Fraction(2) ** scale


def fp32_from_fraction(number):
    """IEEE binary32 nearest-even rounding of a dyadic rational, with subnormals."""
    if number == 0:
        return 0
    sign = 1 if number < 0 else 0
    magnitude = abs(number)
    numerator, denominator = magnitude.numerator, magnitude.denominator
    scale = -(denominator.bit_length() - 1)
    assert denominator == 1 << -scale

    # Keep 62 bits and a sticky bit, which rounds the same as the full value
    length = numerator.bit_length()
    if length > 62:
        drop = length - 62
        sticky = 1 if numerator & ((1 << drop) - 1) else 0
        numerator = (numerator >> drop) | sticky
        scale += drop
    rounded = softfloatpy.ui64_to_f32(softfloatpy.UInt64.from_int(numerator))
    bits = int.from_bytes(rounded.to_bytes(), "big")
    exponent = (bits >> 23) - 127 + scale
    if exponent > 127:
        return FP32_INF | (sign << 31)
    if exponent >= -126:
        return (sign << 31) | ((exponent + 127) << 23) | (bits & 0x7FFFFF)

    # Subnormal range: round to a multiple of 2^-149 directly
    steps = round(magnitude * 2 ** 149)
    return (sign << 31) | steps


@lru_cache(maxsize=None)
def exact(fmt, a_word, b_word, acc_word):
    """Exactly rounded FP32 of the rational sum after the input flush."""
    products, acc = exact_terms(fmt, a_word, b_word, acc_word)
    result = exact_special(products, acc)
    if result is not None:
        return result
    return fp32_from_fraction(exact_sum(fmt, a_word, b_word, acc_word))


def largest_exponent(fmt, a_word, b_word, acc_word):
    """E of the alignment, from the values, or None when every term is zero."""
    products, acc = exact_terms(fmt, a_word, b_word, acc_word)
    exponents = [math.frexp(x)[1] - 1 + math.frexp(y)[1] - 1
                 for x, y in products if x != 0.0 and y != 0.0]
    if acc != 0.0:
        exponents.append(math.frexp(acc)[1] - 1)
    return max(exponents) if exponents else None


@lru_cache(maxsize=None)
def fits_window(fmt, a_word, b_word, acc_word):
    """True when no term has a bit below the window."""
    if exact_sum(fmt, a_word, b_word, acc_word) is None:
        return True
    top = largest_exponent(fmt, a_word, b_word, acc_word)
    if top is None:
        return True
    products, acc = exact_terms(fmt, a_word, b_word, acc_word)
    values = [x * y for x, y in products] + [acc]
    return all(term == 0.0 or dyadic(term)[1] >= top + WINDOW_BOTTOM for term in values)


def ulp_distance(first, second):
    """Number of FP32 steps between two non-NaN words (both zeros count as one)."""
    def ordered(word):
        magnitude = word & 0x7FFFFFFF
        return -magnitude if word >> 31 else magnitude
    return abs(ordered(first) - ordered(second))


def is_normal(word):
    field = (word >> 23) & 0xFF
    return 0 < field < 0xFF


def check_bound(fmt, a_word, b_word, acc_word):
    """Checks the stage result against the exactly rounded sum.

    Returns (status, text) with status "ok" or "fail". A normal result must be
    within one ulp, and equal when no term is cut; a zero result stands for
    anything up to the smallest normal.
    """
    result, _ = stage(fmt, a_word, b_word, acc_word)
    reference = exact(fmt, a_word, b_word, acc_word)
    fits = fits_window(fmt, a_word, b_word, acc_word)
    text = "stage %08x, exact %08x" % (result, reference)
    if FP32_QNAN in (result, reference):
        good = result == reference
    elif (result & 0x7FFFFFFF) == 0:
        magnitude = reference & 0x7FFFFFFF
        good = magnitude <= MIN_NORMAL and (magnitude == 0 or reference >> 31 == result >> 31)
    elif fits:
        good = result == reference
        text += " (no term cut)"
    else:
        good = ulp_distance(result, reference) <= 1
        text += " (a term cut)"
    return ("ok" if good else "fail"), text


# Conversions of the post-processor
def convert(fp32_word, fmt, saturate):
    """FP32 word to an output format code, nearest even, as the post-processor converts."""
    if fmt == FP32:
        return fp32_word
    number = np.array([fp32_word], dtype=np.uint32).view(np.float32)[0]
    bits = width(fmt)
    if np.isnan(number):
        return QNAN[fmt]
    sign = (fp32_word >> 31) << (bits - 1)
    if np.isinf(number):
        if saturate or INFINITY[fmt] is None:
            return sign | LARGEST[fmt]
        return sign | INFINITY[fmt]
    with np.errstate(over="ignore"):
        converted = np.array([number], dtype=np.float32).astype(DTYPE[fmt])
    code = int(converted.view(STORAGE[bits])[0])
    if not np.isfinite(float(converted[0])):
        if saturate or INFINITY[fmt] is None:
            return sign | LARGEST[fmt]
        return sign | INFINITY[fmt]
    return code


def encode(fmt, number):
    """Nearest-even code of a Python float in an element format (no saturation)."""
    with np.errstate(over="ignore"):
        converted = np.array([number], dtype=np.float64).astype(DTYPE[fmt])
    return int(converted.view(STORAGE[width(fmt)])[0])


def fp32_word(number):
    """FP32 word of a Python float, nearest even."""
    with np.errstate(over="ignore"):
        return int(np.array([number], dtype=np.float32).view(np.uint32)[0])
