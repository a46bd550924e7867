#!/usr/bin/env python3
"""Writes the float stage vectors of tb_mac and checks the model against the exact sum."""

import argparse
import importlib.util
import os
import sys
from fractions import Fraction

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.dont_write_bytecode = True

import tad_fp as fp  # noqa: E402

BOUND_NONE, BOUND_ULP, BOUND_EXACT = 0, 1, 2
STAGES = 8


def load(name):
    spec = importlib.util.spec_from_file_location(name, os.path.join(CASES, name + ".py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def element_code(fmt, item):
    return item if isinstance(item, int) else fp.encode(fmt, item)


def acc_word(item):
    return item if isinstance(item, int) else fp.fp32_word(item)


def named(cases):
    for name, fmt, a_items, b_items, acc in cases:
        a_word = fp.pack(fmt, [element_code(fmt, x) for x in a_items])
        b_word = fp.pack(fmt, [element_code(fmt, x) for x in b_items])
        yield name, fmt, a_word, b_word, acc_word(acc)


# Random operands
class Drawer:
    def __init__(self, fmt, seed):
        self.fmt = fmt
        self.rng = np.random.default_rng(seed)
        self.exp_bits, self.man_bits, self.bias, self.bits = fp.LAYOUT[fmt]
        self.count = 32 // self.bits
        self.top_field = (1 << self.exp_bits) - 1 if fmt == fp.E4M3 else (1 << self.exp_bits) - 2

    def integer(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def element(self, field):
        field = min(max(field, 1), self.top_field)
        mantissa = self.integer(0, (1 << self.man_bits) - 1)
        if self.fmt == fp.E4M3 and field == 15:
            mantissa = min(mantissa, 6)
        sign = self.integer(0, 1)
        return (sign << (self.bits - 1)) | (field << self.man_bits) | mantissa

    def negate(self, code):
        return code ^ (1 << (self.bits - 1))

    def fp32(self, exponent):
        exponent = min(max(exponent, -126), 127)
        mantissa = self.integer(0, (1 << 23) - 1)
        return (self.integer(0, 1) << 31) | ((exponent + 127) << 23) | mantissa

    def fields(self, kind):
        if kind == "near":
            # BF16 products of two fields above about 190 always overflow
            base = self.integer(64, 190) if self.fmt == fp.BF16 else self.integer(1, self.top_field)
            return [base + self.integer(-2, 2) for _ in range(self.count)]
        if kind == "tiny":
            return [self.integer(1, 3) for _ in range(self.count)]
        if kind == "large":
            return [self.integer(self.top_field - 2, self.top_field) for _ in range(self.count)]
        return [self.integer(1, self.top_field) for _ in range(self.count)]

    def acc_near(self, a_codes, b_codes):
        """An incoming value placed relative to the largest product exponent."""
        exponents = []
        for x, y in zip(a_codes, b_codes):
            kind_a, _, _, exp_a = fp.decode(self.fmt, x)
            kind_b, _, _, exp_b = fp.decode(self.fmt, y)
            if kind_a == kind_b == "normal":
                exponents.append(exp_a + exp_b)
        top = max(exponents) if exponents else self.integer(-126, 127)
        pick = self.rng.random()
        if pick < 0.1:
            return 0
        if pick < 0.45:
            return self.fp32(top + self.integer(-3, 3))
        if pick < 0.65:
            return self.fp32(top + self.integer(-25, -18))
        if pick < 0.8:
            return self.fp32(top + self.integer(-90, -26))
        return self.fp32(top + self.integer(4, 40))

    def draw(self):
        """(category, a word, b word, incoming word)."""
        pick = self.rng.random()
        if pick < 0.1:
            category = "bits"
            a_codes = [self.integer(0, (1 << self.bits) - 1) for _ in range(self.count)]
            b_codes = [self.integer(0, (1 << self.bits) - 1) for _ in range(self.count)]
            acc = self.integer(0, 0xFFFFFFFF) if self.rng.random() < 0.4 else None
        else:
            category = ("spread" if pick < 0.35 else "near" if pick < 0.55 else
                        "cancel" if pick < 0.85 else "tiny" if pick < 0.95 else "large")
            shape = "near" if category in ("near", "cancel") else category
            a_fields = self.fields(shape)
            b_fields = self.fields(shape)
            if category == "spread" and self.fmt == fp.BF16:
                # Most BF16 pairs drawn over the whole range overflow, so aim
                # the product exponents at the FP32 range and a little beyond
                b_fields = [self.integer(-160, 135) - (f - self.bias) + self.bias for f in a_fields]
            a_codes = [self.element(f) for f in a_fields]
            b_codes = [self.element(f) for f in b_fields]
            for i in range(self.count):
                if self.rng.random() < 0.08:
                    (a_codes if self.rng.random() < 0.5 else b_codes)[i] = 0
            acc = None
            if category == "tiny" and self.rng.random() < 0.5:
                acc = 0
        if category == "cancel":
            acc = self.cancel(a_codes, b_codes)
        if acc is None:
            acc = self.acc_near(a_codes, b_codes)
        return category, fp.pack(self.fmt, a_codes), fp.pack(self.fmt, b_codes), acc

    def cancel(self, a_codes, b_codes):
        """Cancels products against each other or against the incoming value."""
        pick = self.rng.random()
        if pick < 0.4 and self.count >= 2:
            i, j = self.rng.choice(self.count, 2, replace=False)
            a_codes[j] = self.negate(a_codes[i])
            b_codes[j] = b_codes[i]
            if self.rng.random() < 0.5:
                a_codes[j] = (a_codes[j] + self.integer(-1, 1)) & ((1 << self.bits) - 1)
            return None
        # Incoming value near minus the product sum, a few ulps off
        total = fp.exact_sum(self.fmt, fp.pack(self.fmt, a_codes), fp.pack(self.fmt, b_codes), 0)
        if total is None or total == 0:
            return None
        word = fp.fp32_from_fraction(-total)
        if not fp.is_normal(word):
            return None
        return (word + self.integer(-3, 3)) & 0xFFFFFFFF

    def product_exponent(self, code_a, code_b):
        _, _, _, exp_a = fp.decode(self.fmt, code_a)
        _, _, _, exp_b = fp.decode(self.fmt, code_b)
        return exp_a + exp_b

    def pair(self, target):
        """Two elements whose exponents add up to target, as near as the format allows."""
        low, high = 1 - self.bias, self.top_field - self.bias
        exp_a = min(max(target - self.integer(low, high), low), high)
        exp_b = min(max(target - exp_a, low), high)
        return self.element(exp_a + self.bias), self.element(exp_b + self.bias)

    def isolated(self):
        """(category, a word, b word, incoming word) with terms that cancel, or
        nearly, beside one term far below them."""
        near = self.rng.random() < 0.3
        # Only a BF16 product reaches far enough below another to be cut
        if self.fmt == fp.BF16 and self.rng.random() < 0.5:
            category = "acc_cancels"
        else:
            category = "products_cancel"
        if category == "acc_cancels":
            # c is minus one product and the other product lies below the
            # window, often straddling its bottom
            keep = self.integer(0, 1)
            a_codes = [0, 0]
            b_codes = [0, 0]
            a_codes[keep], b_codes[keep] = self.pair(self.integer(-100, 100))
            total = fp.exact_sum(self.fmt, fp.pack(self.fmt, a_codes), fp.pack(self.fmt, b_codes), 0)
            top = self.product_exponent(a_codes[keep], b_codes[keep])
            a_codes[1 - keep], b_codes[1 - keep] = self.pair(top - 60 - self.integer(0, 80))
            acc = fp.fp32_from_fraction(-total)
            if near:
                acc = (acc + self.integer(-3, 3)) & 0xFFFFFFFF
        else:
            # Products in pairs of opposite sign, and c below the window
            fields = self.fields("any")
            a_codes = [self.element(f) for f in fields]
            b_codes = [self.element(f) for f in self.fields("any")]
            for first in range(0, self.count, 2):
                if self.rng.random() < 0.5:
                    a_codes[first + 1] = self.negate(a_codes[first])
                    b_codes[first + 1] = b_codes[first]
                else:
                    a_codes[first + 1] = b_codes[first]
                    b_codes[first + 1] = self.negate(a_codes[first])
                if first > 0 and self.rng.random() < 0.3:
                    a_codes[first] = a_codes[first + 1] = 0
            if near:
                slot = self.integer(0, self.count - 1)
                a_codes[slot] = (a_codes[slot] & ~1) | (1 - (a_codes[slot] & 1))
                if fp.decode(self.fmt, a_codes[slot])[0] != "normal":
                    a_codes[slot] = 0
            exponents = [self.product_exponent(x, y) for x, y in zip(a_codes, b_codes)
                         if fp.decode(self.fmt, x)[0] == fp.decode(self.fmt, y)[0] == "normal"]
            top = max(exponents) if exponents else 0
            acc = self.fp32(top - 69 - self.integer(0, 60))
        return category, fp.pack(self.fmt, a_codes), fp.pack(self.fmt, b_codes), acc


def line(name, fmt, a_word, b_word, acc, bound):
    result, flags = fp.stage(fmt, a_word, b_word, acc)
    reference = fp.exact(fmt, a_word, b_word, acc)
    return "%s %x %08x %08x %08x %08x %x %08x %x" % (name, fmt, a_word, b_word, acc, result, flags,
                                                     reference, bound)


def bound_code(fmt, a_word, b_word, acc, failures):
    status, text = fp.check_bound(fmt, a_word, b_word, acc)
    if status != "ok":
        failures.append("model against the exact sum, %s a %08x b %08x incoming %08x: %s" % (
            fp.NAMES[fmt], a_word, b_word, acc, text))
        return BOUND_NONE
    result, _ = fp.stage(fmt, a_word, b_word, acc)
    if not fp.is_normal(result):
        return BOUND_NONE
    return BOUND_EXACT if fp.fits_window(fmt, a_word, b_word, acc) else BOUND_ULP


def isolated_rule(fmt, a_word, b_word, acc):
    """True when exactly one term has a bit below the window and the others add up to zero."""
    if fp.exact_sum(fmt, a_word, b_word, acc) is None:
        return False
    top = fp.largest_exponent(fmt, a_word, b_word, acc)
    if top is None:
        return False
    unit = Fraction(2) ** (top + fp.WINDOW_BOTTOM)
    products, incoming = fp.exact_terms(fmt, a_word, b_word, acc)
    values = [Fraction(x) * Fraction(y) for x, y in products] + [Fraction(incoming)]
    cut = [value for value in values if (value / unit).denominator != 1]
    return len(cut) == 1 and sum(values) == cut[0]


def tally_row(tally, category, fmt, a_word, b_word, acc):
    result, _ = fp.stage(fmt, a_word, b_word, acc)
    keys = [category]
    if isolated_rule(fmt, a_word, b_word, acc):
        keys.append("isolated")
    if fp.is_normal(result):
        keys.append("normal")
        keys.append("in window" if fp.fits_window(fmt, a_word, b_word, acc) else "cut")
        top = fp.largest_exponent(fmt, a_word, b_word, acc)
        total = fp.exact_sum(fmt, a_word, b_word, acc)
        if abs(total) < 2.0 ** (top - 10):
            keys.append("cancelled 10+ bits")
    else:
        keys.append({0: "zero", fp.FLAG_ZERO: "zero", fp.FLAG_INF: "inf",
                     fp.FLAG_NAN: "nan"}[fp.flags_of(result)])
    for key in keys:
        tally[key] = tally.get(key, 0) + 1


def print_tally(title, fmt, tally):
    counts = ", ".join("%s %d" % item for item in sorted(tally.items()))
    print("%s %s: %s" % (title, fp.NAMES[fmt], counts))


def conversion_misses(count, seed):
    """BF16 and FP16 conversions of the model against SoftFloat's, without saturation."""
    rng = np.random.default_rng(seed)
    misses = []
    for _ in range(count):
        word = int(rng.integers(0, 1 << 32))
        if rng.random() < 0.5:
            word = (word & 0x807FFFFF) | (int(rng.integers(96, 146)) << 23)
        single = fp.softfloatpy.Float32.from_bytes(word.to_bytes(4, "big"))
        if single.is_nan():
            continue
        for fmt, convert in ((fp.FP16, fp.softfloatpy.f32_to_f16),
                             (fp.BF16, fp.softfloatpy.f32_to_bf16)):
            reference = int.from_bytes(convert(single).to_bytes(), "big")
            if fp.convert(word, fmt, False) != reference:
                misses.append("%s of %08x: model %04x, SoftFloat %04x" % (
                    fp.NAMES[fmt], word, fp.convert(word, fmt, False), reference))
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for the vector files")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    failures = []

    # Directed, then random rows of every format in a shuffled order
    rows = []
    for name, fmt, a_word, b_word, acc in named(load("mac_fp_directed").CASES):
        rows.append((name, fmt, a_word, b_word, acc))
    plan = load("mac_fp_random")
    drawn = []
    for fmt, seed in sorted(plan.SEEDS.items()):
        drawer = Drawer(fmt, seed)
        tally = {}
        for index in range(plan.COUNT):
            category, a_word, b_word, acc = drawer.draw()
            drawn.append(("%s_%s_%04d" % (fp.NAMES[fmt].lower(), category, index), fmt, a_word,
                          b_word, acc))
            tally_row(tally, category, fmt, a_word, b_word, acc)
        print_tally("random", fmt, tally)
    order = np.random.default_rng(plan.ORDER_SEED).permutation(len(drawn))
    rows += [drawn[i] for i in order]

    with open(os.path.join(args.out, "fp_vectors.txt"), "w") as vectors:
        for row in rows:
            vectors.write(line(*row, bound_code(*row[1:], failures)) + "\n")

    # Cancellation beside a cut term: directed rows, then random rows of
    # terms that cancel, or nearly, beside one term far below them
    cancel = list(named(load("mac_fp_cancel").CASES))
    for fmt, seed in sorted(plan.SEEDS.items()):
        drawer = Drawer(fmt, seed + plan.ISOLATED_SEED_OFFSET)
        tally = {}
        for index in range(plan.ISOLATED_COUNT):
            category, a_word, b_word, acc = drawer.isolated()
            cancel.append(("%s_%s_%04d" % (fp.NAMES[fmt].lower(), category, index), fmt, a_word,
                           b_word, acc))
            tally_row(tally, category, fmt, a_word, b_word, acc)
        print_tally("cancellation", fmt, tally)
    with open(os.path.join(args.out, "fp_cancel.txt"), "w") as vectors:
        for row in cancel:
            vectors.write(line(*row, bound_code(*row[1:], failures)) + "\n")
    with open(os.path.join(args.out, "fp_cancel_isolated.txt"), "w") as count:
        count.write("%d\n" % sum(isolated_rule(*row[1:]) for row in cancel))

    # Array rows: one A row per row, 32 channels of a seed and B row each,
    # and the model's sum after stage 7
    with open(os.path.join(args.out, "fp_array.txt"), "w") as vectors:
        for fmt, seed in sorted(plan.SEEDS.items()):
            drawer = Drawer(fmt, seed + plan.ARRAY_SEED_OFFSET)
            for _ in range(plan.ARRAY_ROWS):
                a_row = [drawer.draw()[1] for _ in range(STAGES)]
                fields = ["%x" % fmt] + ["%08x" % word for word in a_row]
                for _ in range(32):
                    total = drawer.draw()[3]
                    b_row = [drawer.draw()[2] for _ in range(STAGES)]
                    fields += ["%08x" % total] + ["%08x" % word for word in b_row]
                    for a_word, b_word in zip(a_row, b_row):
                        total, flags = fp.stage(fmt, a_word, b_word, total)
                    fields += ["%08x" % total, "%x" % flags]
                vectors.write(" ".join(fields) + "\n")

    failures += ["conversion " + miss for miss in conversion_misses(2000, plan.ORDER_SEED)]
    print("%d vectors, %d cancellation vectors" % (len(rows), len(cancel)))
    for case in failures:
        print("FAIL " + case)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
