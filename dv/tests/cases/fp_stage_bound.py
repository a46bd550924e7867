# Float stage model against the exactly rounded sum: named rows, the
# structured cancellation families and the seeds of the random sweep
from tad_fp import BF16, E4M3, E5M2, FP16

FP8 = (E4M3, E5M2)
ALL = (E4M3, E5M2, BF16, FP16)

C_ROOT = 1 + 2.0 ** -5
MAX32 = 0x7F7FFFFF
MIN32 = 0x00800000
NEG = 0x80000000

# Named rows as (name, format, A elements, B elements, incoming, stage word or
# None). Floats are encoded to nearest; ints are raw codes and words.
NAMED = [
    ("spec_example_bf16", BF16, [C_ROOT, 2.0 ** -50], [-C_ROOT, 2.0 ** -50], 0x3F882000, 0x0D800000),
    ("spec_example_swapped_slots", BF16, [2.0 ** -50, C_ROOT], [2.0 ** -50, -C_ROOT], 0x3F882000,
     0x0D800000),
    ("spec_example_negative", BF16, [-C_ROOT, -2.0 ** -50], [-C_ROOT, 2.0 ** -50], NEG | 0x3F882000,
     NEG | 0x0D800000),
    ("isolated_product_below_normal", BF16, [C_ROOT, 2.0 ** -64], [-C_ROOT, -2.0 ** -64], 0x3F882000,
     NEG),
    ("isolated_incoming_lowest_normal", E5M2, [3.0, 3.0, 0.0, 0.0], [2.0, -2.0, 0.0, 0.0], MIN32,
     MIN32),
    ("isolated_incoming_fp16", FP16, [1.5, 1.5], [-1.25, 1.25], 0x9C800001, 0x9C800001),
    ("isolated_incoming_e4m3_four_products", E4M3, [1.5, 0.5, -1.0, 0.0], [1.0, 1.0, 2.0, 0.0],
     0x12345679, 0x12345679),
    ("two_products_cut_under_largest", E5M2, [1.0, 3.0, 0.0, 0.0], [1.0, -1.0, 0.0, 0.0], MAX32,
     MAX32),
    ("edge_incoming_fits", BF16, [1.0, 1.0], [1.0, -1.0], 0x1D000001, 0x1D000001),
    ("edge_incoming_straddles", BF16, [1.0, 1.0], [1.0, -1.0], 0x17800001, 0x17800001),
    ("cancel_to_zero_with_negative_zero", BF16, [C_ROOT, -0.0], [-C_ROOT, 1.0], 0x3F882000, 0),
    ("negative_zeros_only", FP16, [-0.0, -0.0], [1.0, -0.0], NEG, 0),
]

# Structured families as (name, formats, outcomes that each format must show
# at least once). An outcome is a window kind of tad_fp.window_case or a result
# class: normal, zero, inf.
FAMILIES = [
    ("pair_cancel_incoming_cut", ALL, ("isolated", "whole")),
    ("product_cancels_incoming_other_cut", (BF16,), ("isolated", "whole")),
    # FP16 products lie above 2^-28, so with the incoming value cancelling one
    # of them the window reaches below the other: it is never cut
    ("product_cancels_incoming_other_deep", (FP16,), ("whole",)),
    ("near_cancel_third_cut", ALL, ("cut",)),
    ("window_edge", ALL, ("isolated", "cut", "whole")),
    ("normal_bottom", ALL, ("isolated", "normal")),
    ("normal_bottom_flush", (BF16,), ("isolated", "cut", "normal", "zero")),
    ("normal_top", ALL, ("cut", "normal")),
    ("normal_top_overflow", (BF16,), ("cut", "inf")),
    ("negative_zero", ALL, ("zero", "whole")),
    ("negative_zero_isolated", FP8, ("isolated",)),
    ("products_sum_zero_incoming_cut", FP8, ("isolated",)),
    ("large_incoming_products_cut", (E4M3, E5M2, FP16), ("cut",)),
]
FAMILY_SEED = 7500

# Distances in bits of the cut term's exponent below E, and rows per distance
DISTANCES = range(40, 200)
REPEATS = 6

# Random sweep, exponents drawn close together so that terms cancel
SEEDS = {E4M3: 7511, E5M2: 7512, BF16: 7513, FP16: 7514}
RANDOM_ROWS = 60000
RANDOM_CHUNK = 5000
RANDOM_LEAST = {"whole": 10000, "cut": 5000, "isolated": 2000}
