#!/usr/bin/env python3
"""Checks the float stage model against the exactly rounded sum, and the array model against it."""

import argparse
import importlib.util
import multiprocessing
import os
import random
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.dont_write_bytecode = True

import tad_fp as fp  # noqa: E402
import tad_model as tm  # noqa: E402


def load(name):
    path = os.path.join(ROOT, "dv", "tests", "cases", name + ".py")
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


PLAN = load("fp_stage_bound")


# Operands of one format
class Maker:
    def __init__(self, fmt, rng):
        self.fmt = fmt
        self.rng = rng
        exp_bits, self.man_bits, self.bias, self.bits = fp.LAYOUT[fmt]
        self.low = 1 - self.bias
        self.high = (1 << exp_bits) - 2 - self.bias + (fmt == fp.E4M3)
        self.slots = 32 // self.bits
        self.sign_bit = 1 << (self.bits - 1)

    def element(self, exponent, sign=None, mantissa=None):
        assert self.low <= exponent <= self.high
        largest = (1 << self.man_bits) - 1 - (self.fmt == fp.E4M3 and exponent == self.high)
        if mantissa is None:
            mantissa = self.rng.randint(0, largest)
        sign = self.rng.getrandbits(1) if sign is None else sign
        field = (exponent + self.bias) << self.man_bits
        return sign * self.sign_bit | field | min(mantissa, largest)

    def product(self, exponent, sign=None, plain=False):
        """Element pair whose exponents add up to exponent, or None when no pair does.
        A plain pair has mantissas of zero, so its product is a power of two."""
        first_low = max(self.low, exponent - self.high)
        first_high = min(self.high, exponent - self.low)
        if first_low > first_high:
            return None
        first = self.rng.randint(first_low, first_high)
        mantissa = 0 if plain else None
        return (self.element(first, sign, mantissa), self.element(exponent - first, 0, mantissa))

    def products(self):
        return 2 * self.low, 2 * self.high

    def negated(self, pair):
        return pair[0] ^ self.sign_bit, pair[1]

    def nudged(self, pair):
        """The pair with A one code up or down, within the same binade."""
        code = pair[0]
        mantissa = code & ((1 << self.man_bits) - 1)
        step = 1 if mantissa == 0 else -1 if mantissa == (1 << self.man_bits) - 1 else \
            self.rng.choice((-1, 1))
        if self.fmt == fp.E4M3 and (code & 0x7F) == 0x7E:
            step = -1
        return code + step, pair[1]

    def words(self, pairs, acc, shuffle=True):
        """A and B words with the pairs in random slots and zeros elsewhere, or
        None when a pair or the incoming value could not be made."""
        if acc is None or None in pairs:
            return None
        assert len(pairs) <= self.slots
        slots = list(range(self.slots))
        if shuffle:
            self.rng.shuffle(slots)
        a_codes = [0] * self.slots
        b_codes = [0] * self.slots
        for slot, (a_code, b_code) in zip(slots, pairs):
            a_codes[slot] = a_code
            b_codes[slot] = b_code
        return fp.pack(self.fmt, a_codes), fp.pack(self.fmt, b_codes), acc

    def fp32(self, exponent, sign=None, mantissa=None):
        """A normal FP32 word, or None outside the normal range."""
        if not -126 <= exponent <= 127:
            return None
        if mantissa is None:
            mantissa = self.rng.choice((self.rng.getrandbits(23), self.rng.getrandbits(23), 0, 1,
                                        0x7FFFFF, self.rng.getrandbits(23) | 1))
        sign = self.rng.getrandbits(1) if sign is None else sign
        return sign << 31 | (exponent + 127) << 23 | mantissa

    def sum_word(self, pairs, step=0):
        """FP32 word of minus the sum of the pairs' products (exact for one
        product of BF16 or FP16), moved by step codes towards zero or away."""
        if None in pairs:
            return None
        a_word, b_word, _ = self.words(pairs, 0, shuffle=False)
        total = fp.exact_sum(self.fmt, a_word, b_word, 0)
        if total is None or total == 0:
            return None
        word = fp.fp32_from_fraction(-total)
        if not fp.is_normal(word):
            return None
        word += step
        return word if fp.is_normal(word) else None


def pick_exponent(maker, low, high):
    return maker.rng.randint(low, high) if low <= high else None


# Structured families; each yields (a word, b word, incoming word) rows
def pair_cancel_incoming_cut(maker, distance):
    low, high = maker.products()
    top = pick_exponent(maker, max(low, distance - 126), high)
    if top is None:
        return
    pair = maker.product(top)
    pairs = [pair, maker.negated(pair)]
    if maker.slots == 4 and maker.rng.random() < 0.5:
        other = maker.product(maker.rng.randint(low, top))
        pairs += [other, maker.negated(other)]
    yield maker.words(pairs, maker.fp32(top - distance))


def product_cancels_incoming_other_cut(maker, distance):
    low, high = maker.products()
    top = pick_exponent(maker, max(low, -126, low + distance), min(high, 127))
    if top is None:
        return
    pair = maker.product(top)
    acc = maker.sum_word([pair])
    other = maker.product(top - distance)
    if acc is not None and other is not None:
        yield maker.words([pair, other], acc)


def product_cancels_incoming_other_deep(maker, distance):
    # the other product as far below as the format allows
    low, high = maker.products()
    top = pick_exponent(maker, low, high)
    pair = maker.product(top)
    other = maker.product(max(low, top - distance))
    yield maker.words([pair, other], maker.sum_word([pair]))


def near_cancel_third_cut(maker, distance):
    low, high = maker.products()
    top = pick_exponent(maker, max(low, distance - 126, -126), min(high, 127))
    if top is None:
        return
    pair = maker.product(top, plain=maker.rng.random() < 0.5)

    # incoming value a few codes off minus the product, third a cut product
    if maker.slots == 2:
        acc = maker.sum_word([pair], step=maker.rng.choice((-2, -1, 1, 2)))
        other = maker.product(top - distance)
        if acc is not None and other is not None:
            yield maker.words([pair, other], acc)

    # two products a code apart, and a cut incoming value
    pairs = [pair, maker.negated(maker.nudged(pair))]
    if maker.slots == 4 and maker.rng.random() < 0.5:
        other = maker.product(maker.rng.randint(low, top))
        pairs += [other, maker.negated(other)]
    acc = maker.fp32(top - distance)
    if acc is not None:
        yield maker.words(pairs, acc)


def window_edge(maker, distance):
    # incoming exponents from E - 95 to E - 66 and BF16 products from E - 96 to
    # E - 74, with every distance in the sweep folded into those ranges
    low, high = maker.products()
    top = pick_exponent(maker, max(low, -126 + 95), min(high, 127))
    if top is None:
        return
    pair = maker.product(top)
    cancel = maker.rng.random() < 0.6
    partner = maker.negated(pair) if cancel else maker.product(top - maker.rng.randint(0, 3))
    mantissa = maker.rng.choice((None, 1, 0x7FFFFF, 0, 0x400000))
    acc = maker.fp32(top - 66 - distance % 30, mantissa=mantissa)
    yield maker.words([pair, partner], acc)
    if maker.fmt == fp.BF16:
        other = maker.product(top - 74 - distance % 23)
        if other is not None:
            acc = maker.sum_word([pair]) if cancel else maker.fp32(top - maker.rng.randint(0, 3))
            yield maker.words([pair, other], acc)


def normal_bottom(maker, distance):
    # products cancel, incoming value among the lowest normals and cut
    low, high = maker.products()
    top = pick_exponent(maker, max(low, -55), high)
    pair = maker.product(top)
    mantissa = maker.rng.choice((None, 0, 1, 0x7FFFFF))
    acc = maker.fp32(-126 + distance % 3, mantissa=mantissa)
    yield maker.words([pair, maker.negated(pair)], acc)


def normal_bottom_flush(maker, distance):
    # product and incoming value cancel, the cut product near 2^-126
    pair = maker.product(maker.rng.randint(-40, 10))
    other = maker.product(-129 + distance % 6)
    yield maker.words([pair, other], maker.sum_word([pair]))

    # two tiny products a code apart, their difference around 2^-126
    pair = maker.product(maker.rng.randint(-124, -110))
    yield maker.words([pair, maker.negated(maker.nudged(pair))], 0)

    # incoming value and a product cancel at 2^-126, a product far below
    pair = maker.product(-126)
    other = maker.product(-126 - distance // 2)
    yield maker.words([pair, other], maker.sum_word([pair], step=maker.rng.choice((0, 0, -1, 1))))


def normal_top(maker, distance):
    low, high = maker.products()
    mantissa = maker.rng.choice((None, 0x7FFFFF, 0x7FFFFE))
    acc = maker.fp32(maker.rng.randint(126, 127), mantissa=mantissa)
    if maker.fmt == fp.BF16:
        # a product near half an ulp of the incoming value, a second one cut
        exponent = (acc >> 23 & 0xFF) - 127
        half = maker.product(exponent - 24 + maker.rng.randint(-1, 0), sign=acc >> 31)
        other = maker.product(exponent - distance)
        yield maker.words([half, other], acc)
    else:
        top = pick_exponent(maker, low, high)
        yield maker.words([maker.product(top), maker.product(top - 3)], acc)


def normal_top_overflow(maker, distance):
    # products a code apart near the top of the range, the incoming value cut
    top = maker.rng.randint(125, 140)
    pair = maker.product(top)
    yield maker.words([pair, maker.negated(maker.nudged(pair))], maker.fp32(top - distance))
    acc = maker.fp32(top - 1, sign=pair[0] >> 15)
    yield maker.words([pair, maker.product(top - distance)], acc)


def negative_zero(maker, distance):
    low, high = maker.products()
    zero = maker.sign_bit
    denormal = maker.sign_bit | maker.rng.randint(1, (1 << maker.man_bits) - 1)
    top = pick_exponent(maker, max(low, distance - 126), high)
    if top is None:
        return
    pair = maker.product(top)
    pick = distance % 4

    # zeros of both signs only
    if pick == 0:
        pairs = [(maker.rng.choice((0, zero, denormal)), maker.rng.choice((0, zero, denormal)))
                 for _ in range(maker.slots)]
        yield maker.words(pairs, maker.rng.choice((0, 0x80000000, 0x80000001)))

    # an exact zero sum beside negative zeros
    elif pick == 1:
        pairs = [pair, maker.negated(pair)] + [(zero, pair[1])] * (maker.slots - 2)
        yield maker.words(pairs, 0x80000000)

    # negative zero products beside an incoming value
    elif pick == 2:
        yield maker.words([(pair[0], zero), (zero, pair[1])], maker.fp32(top - distance))

    # a product and the incoming value cancel, the other product a negative zero
    else:
        acc = maker.sum_word([pair])
        if acc is not None:
            yield maker.words([pair, (denormal, pair[1])], acc)


def negative_zero_isolated(maker, distance):
    # a negative zero product beside a cancelling pair and a cut incoming value
    low, high = maker.products()
    top = pick_exponent(maker, max(low, distance - 126), high)
    if top is None:
        return
    pair = maker.product(top)
    zero = (pair[0], maker.sign_bit) if maker.rng.random() < 0.5 else (maker.sign_bit, pair[1])
    yield maker.words([pair, maker.negated(pair), zero], maker.fp32(top - distance))


class ProductTable:
    """Every product of two positive normal FP8 elements, in units of 2^-32, by value."""

    def __init__(self, fmt):
        codes = [code for code in range(1, 0x80) if fp.decode(fmt, code)[0] == "normal"]
        self.pairs = {}
        for a_code in codes:
            for b_code in codes:
                units = int(fp.value(fmt, a_code) * fp.value(fmt, b_code) * 2.0 ** 32)
                self.pairs.setdefault(units, []).append((a_code, b_code))
        self.values = sorted(self.pairs)


TABLES = {}


def products_sum_zero_incoming_cut(maker, distance):
    """Three or four products that add up to zero without cancelling in pairs."""
    if maker.fmt not in TABLES:
        TABLES[maker.fmt] = ProductTable(maker.fmt)
    table = TABLES[maker.fmt]
    values = table.values
    for _ in range(500):
        # a product as the sum of two or three products just below it
        largest = maker.rng.randrange(8, len(values))
        parts = [values[maker.rng.randrange(max(0, largest - 60), largest)]]
        if maker.rng.random() < 0.5:
            parts.append(values[maker.rng.randrange(max(0, largest - 60), largest)])
        rest = values[largest] - sum(parts)
        if rest in table.pairs:
            break
    else:
        return
    sign = maker.rng.getrandbits(1) * 0x80
    pairs = [(a_code ^ sign, b_code) for a_code, b_code in
             [maker.rng.choice(table.pairs[value]) for value in parts + [rest]]]
    a_code, b_code = maker.rng.choice(table.pairs[values[largest]])
    pairs.append((a_code ^ sign ^ 0x80, b_code))
    top = max(fp.decode(maker.fmt, a)[3] + fp.decode(maker.fmt, b)[3] for a, b in pairs)
    acc = maker.fp32(top - distance)
    if acc is not None:
        yield maker.words(pairs, acc)


def large_incoming_products_cut(maker, distance):
    low, high = maker.products()
    acc = maker.fp32(maker.rng.randint(high + 30, 127))
    pairs = [maker.product(maker.rng.randint(low, high)) for _ in range(maker.slots)]
    if maker.rng.random() < 0.5:
        pairs[1] = maker.negated(pairs[0])
    yield maker.words(pairs, acc)


FAMILY_ROWS = {name: globals()[name] for name, _, _ in PLAN.FAMILIES}


# Random sweep
def random_rows(fmt, seed, chunk, count):
    rng = random.Random("%d %d %d" % (seed, fmt, chunk))
    maker = Maker(fmt, rng)
    low, high = maker.products()

    # BF16 centres kept near the FP32 range, where most sums are finite
    centre_low, centre_high = (-170, 135) if fmt == fp.BF16 else (low, high)
    rows = []
    while len(rows) < count:
        centre = rng.randint(centre_low, centre_high)
        pairs = []
        for slot in range(maker.slots):
            pick = rng.random()
            if pick < 0.1:
                pairs.append((rng.choice((0, maker.sign_bit)), rng.getrandbits(maker.bits)))
            elif pick < 0.45 and pairs and pairs[-1] is not None and pairs[-1][0] & ~maker.sign_bit:
                pair = maker.negated(pairs[-1])
                pairs.append(maker.nudged(pair) if rng.random() < 0.25 else pair)
            elif pick < 0.8:
                pairs.append(maker.product(min(max(centre + rng.randint(-2, 2), low), high)))
            elif pick < 0.97:
                pairs.append(maker.product(max(centre - rng.randint(3, 130), low)))
            else:
                pairs.append((rng.getrandbits(maker.bits), rng.getrandbits(maker.bits)))
        if rng.random() < 0.2:
            # products in exactly cancelling pairs, or zeros
            pairs = pairs[:maker.slots // 2]
            pairs += [maker.negated(pair) if pair is not None and rng.random() < 0.9 else (0, 0)
                      for pair in pairs]
        pairs = [pair for pair in pairs if pair is not None]
        rng.shuffle(pairs)

        # incoming value against all the products or one of them, far below, or any
        pick = rng.random()
        step = rng.choice((0, 0, 0, -1, 1, -2, 2))
        if pick < 0.2:
            acc = maker.sum_word(pairs, step=step)
        elif pick < 0.4 and pairs:
            acc = maker.sum_word(pairs[:1], step=step)
        elif pick < 0.7:
            acc = maker.fp32(centre - rng.randint(60, 130))
        elif pick < 0.78:
            acc = rng.choice((0, 0x80000000, rng.getrandbits(23), 0x80000000 | rng.getrandbits(23)))
        elif pick < 0.8:
            acc = rng.choice((0x7F800000, 0xFF800000, 0x7FC00000, rng.getrandbits(32)))
        else:
            acc = maker.fp32(centre + rng.randint(-30, 30))
        rows.append(maker.words(pairs, acc if acc is not None else 0))
    return rows


def structured_rows(fmt, family):
    rng = random.Random("%d %d %s" % (PLAN.FAMILY_SEED, fmt, family))
    maker = Maker(fmt, rng)
    rows = []
    for distance in PLAN.DISTANCES:
        for _ in range(PLAN.REPEATS):
            rows += [row for row in FAMILY_ROWS[family](maker, distance) if row is not None]
    return rows


def outcome(word):
    if fp.is_normal(word):
        return "normal"
    if word & 0x7FFFFFFF == 0:
        return "zero"
    return {fp.FLAG_INF: "inf", fp.FLAG_NAN: "nan"}.get(fp.flags_of(word), "denormal")


def forget():
    """Drops the model's caches, which grow with every distinct row."""
    for name in ("stage", "exact", "exact_sum", "exact_terms", "fits_window", "flushed", "value"):
        getattr(fp, name).cache_clear()


def check(task):
    """Rows of one task with their stage words, tally and misses."""
    label, fmt, family, chunk = task
    if family is None:
        rows = random_rows(fmt, PLAN.SEEDS[fmt], chunk, PLAN.RANDOM_CHUNK)
    else:
        rows = structured_rows(fmt, family)
    words = []
    tally = {}
    misses = []
    for a_word, b_word, acc in rows:
        status, text = fp.check_bound(fmt, a_word, b_word, acc)
        word = fp.stage(fmt, a_word, b_word, acc)[0]
        words.append(word)
        for key in (fp.window_case(fmt, a_word, b_word, acc), outcome(word)):
            tally[key] = tally.get(key, 0) + 1
        if status != "ok":
            misses.append("%s %s a %08x b %08x incoming %08x: %s" % (
                label, fp.NAMES[fmt], a_word, b_word, acc, text))
    forget()
    return label, fmt, rows, words, tally, misses


def named_rows():
    misses = []
    for name, fmt, a_items, b_items, acc, expected in PLAN.NAMED:
        code = (lambda item: item if isinstance(item, int) else fp.encode(fmt, item))
        a_word = fp.pack(fmt, [code(item) for item in a_items])
        b_word = fp.pack(fmt, [code(item) for item in b_items])
        status, text = fp.check_bound(fmt, a_word, b_word, acc)
        word = fp.stage(fmt, a_word, b_word, acc)[0]
        if status != "ok":
            misses.append("%s: %s" % (name, text))
        if expected is not None and word != expected:
            misses.append("%s: stage %08x, the case expects %08x" % (name, word, expected))
    return len(PLAN.NAMED), misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--rows", type=int, default=PLAN.RANDOM_ROWS,
                        help="random rows per format")
    args = parser.parse_args()
    start = time.time()

    count, misses = named_rows()
    tasks = [(name, fmt, name, 0) for name, formats, _ in PLAN.FAMILIES for fmt in formats]
    chunks = -(-args.rows // PLAN.RANDOM_CHUNK)
    tasks += [("random", fmt, None, chunk) for fmt in fp.FLOAT_IN for chunk in range(chunks)]

    # Every row against the exact sum, in worker processes
    tallies = {}
    by_format = {fmt: [] for fmt in fp.FLOAT_IN}
    with multiprocessing.Pool(args.jobs) as pool:
        for label, fmt, rows, words, tally, found in pool.imap(check, tasks):
            count += len(rows)
            misses += found
            by_format[fmt] += [row + (word,) for row, word in zip(rows, words)]
            total = tallies.setdefault((label, fmt), {})
            for key, number in tally.items():
                total[key] = total.get(key, 0) + number

    # The array model of the top-level tests against the scalar one
    for fmt, rows in by_format.items():
        a_words, b_words, accs, words = (np.array(column, dtype=np.int64) for column in zip(*rows))
        array = tm.fp_stage_array(fmt, a_words, b_words, accs) & 0xFFFFFFFF
        for index in np.flatnonzero(array != words)[:20]:
            misses.append("array model %s a %08x b %08x incoming %08x: %08x, tad_fp %08x" % (
                fp.NAMES[fmt], a_words[index], b_words[index], accs[index], array[index],
                words[index]))

    # Each family and format must reach the outcomes it is written for
    wanted = [(name, fmt, needs) for name, formats, needs in PLAN.FAMILIES for fmt in formats]
    wanted += [("random", fmt, tuple(PLAN.RANDOM_LEAST)) for fmt in fp.FLOAT_IN]
    for label, fmt, needs in wanted:
        tally = tallies[(label, fmt)]
        print("%-38s %-5s %s" % (label, fp.NAMES[fmt], ", ".join(
            "%s %d" % item for item in sorted(tally.items()))))
        least = dict.fromkeys(needs, 1)
        if label == "random":
            least = {key: number * args.rows // PLAN.RANDOM_ROWS
                     for key, number in PLAN.RANDOM_LEAST.items()}
        for key, number in least.items():
            if tally.get(key, 0) < number:
                misses.append("%s %s: %d rows of %s, at least %d wanted" % (
                    label, fp.NAMES[fmt], tally.get(key, 0), key, number))

    for line in misses[:40]:
        print("FAIL " + line)
    print("check_fp_bound: %d rows, %d failures, %.1f s" % (count, len(misses),
                                                           time.time() - start))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
