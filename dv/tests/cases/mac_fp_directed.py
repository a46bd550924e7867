# Named corner cases of the float stage. Elements and incoming values given as
# Python floats are encoded to nearest; ints are raw codes and words.
from tad_fp import BF16, E4M3, E5M2, FP16

INF = float("inf")
MAX32 = 0x7F7FFFFF
MIN32 = 0x00800000
NEG = 0x80000000

CASES = [
    # Zero incoming value, both products below the FP32 exponent range
    ("tiny_products_flush_positive", BF16, [2.0 ** -64, 2.0 ** -64], [2.0 ** -65, 2.0 ** -66], 0.0),
    ("tiny_products_flush_negative", BF16, [-2.0 ** -64, 2.0 ** -64], [2.0 ** -65, -2.0 ** -66], 0.0),
    ("tiny_products_sum_normal", BF16, [1.75 * 2.0 ** -64, 1.75 * 2.0 ** -64],
     [1.875 * 2.0 ** -64, 1.875 * 2.0 ** -64], 0.0),
    ("tiny_products_sum_normal_negative", BF16, [-1.75 * 2.0 ** -64, 1.75 * 2.0 ** -64],
     [1.875 * 2.0 ** -64, -1.875 * 2.0 ** -64], 0.0),
    ("tiny_products_deep", BF16, [2.0 ** -100, 2.0 ** -110], [2.0 ** -100, 2.0 ** -110], 0.0),

    # Denormal incoming value, flushed
    ("acc_denormal_beside_one", FP16, [1.0, 0.0], [1.0, 0.0], 0x00400000),
    ("acc_denormal_negative_alone", BF16, [0.0, 0.0], [0.0, 0.0], 0x807FFFFF),
    ("acc_denormal_beside_tiny_product", BF16, [2.0 ** -60, 0.0], [2.0 ** -60, 0.0], 0x00000001),
    ("acc_denormal_fp8", E4M3, [1.0, 2.0, 0.0, 0.0], [0.5, 0.25, 0.0, 0.0], 0x80012345),

    # Tiny negative sums at rounding boundaries
    ("tiny_negative_tie_below_normal", BF16, [2.0 ** -75, 0.0], [2.0 ** -75, 0.0], NEG | MIN32),
    ("tiny_negative_rounds_up_to_normal", BF16, [2.0 ** -75, 0.0], [2.0 ** -76, 0.0], NEG | MIN32),
    ("tiny_negative_exact_below_twice_normal", BF16, [2.0 ** -75, 0.0], [2.0 ** -74, 0.0],
     NEG | 0x01000000),
    ("tiny_negative_tie_to_even", BF16, [2.0 ** -75, 0.0], [2.0 ** -75, 0.0], NEG | 0x01000000),
    ("tiny_negative_products_only", BF16, [-1.5 * 2.0 ** -63, 2.0 ** -64],
     [2.0 ** -63, 1.5 * 2.0 ** -64], 0.0),
    ("negative_tie_even_down", BF16, [-2.0 ** -12, 0.0], [2.0 ** -12, 0.0], -1.0),
    ("negative_above_tie_up", BF16, [-1.5 * 2.0 ** -12, 0.0], [2.0 ** -12, 0.0], -1.0),

    # Infinity times zero beside finite terms
    ("inf_times_zero_e5m2", E5M2, [INF, 1.0, 2.0, 0.5], [0.0, 1.0, 1.0, 1.0], 1.0),
    ("inf_times_zero_bf16", BF16, [3.0, INF], [2.0, 0.0], 1.0),
    ("zero_times_neg_inf_fp16", FP16, [0.0, 1.5], [-INF, 2.0], -3.0),
    ("inf_times_denormal_fp16", FP16, [INF, 1.0], [0x0001, 1.0], 0.0),

    # Overflow to each signed infinity, and just short of it
    ("overflow_positive_products", BF16, [2.0 ** 127, 2.0 ** 127], [2.0 ** 127, 1.0], 0.0),
    ("overflow_negative_products", BF16, [-2.0 ** 127, 0.0], [2.0 ** 127, 0.0], 1.0),
    ("overflow_positive_tie", BF16, [2.0 ** 51, 0.0], [2.0 ** 52, 0.0], MAX32),
    ("overflow_negative_tie", BF16, [-2.0 ** 51, 0.0], [2.0 ** 52, 0.0], NEG | MAX32),
    ("largest_kept_below_tie", BF16, [2.0 ** 51, 0.0], [2.0 ** 51, 0.0], MAX32),
    ("largest_fp16_products", FP16, [65504.0, 65504.0], [65504.0, 65504.0], 0.0),

    # NaN from each source
    ("nan_in_a_e5m2", E5M2, [1.0, 0x7E, 1.0, 1.0], [1.0, 1.0, 1.0, 1.0], 0.0),
    ("nan_in_b_bf16", BF16, [1.0, 2.0], [0xFFC1, 2.0], 0.0),
    ("nan_in_a_fp16_beside_inf", FP16, [0x7E01, INF], [1.0, 1.0], 0.0),
    ("nan_in_acc", BF16, [1.0, 2.0], [1.0, 2.0], 0x7FC00000),
    ("signaling_nan_in_acc", E5M2, [1.0, 2.0, 0.0, 0.0], [1.0, 2.0, 0.0, 0.0], 0x7F800001),
    ("negative_nan_in_acc", FP16, [0.0, 0.0], [0.0, 0.0], 0xFFFFFFFF),
    ("nan_times_zero", BF16, [0x7FC0, 1.0], [0.0, 1.0], 0.0),
    ("inf_minus_inf_products", E5M2, [INF, INF, 0.0, 0.0], [1.0, -1.0, 0.0, 0.0], 0.0),
    ("inf_minus_inf_acc", BF16, [INF, 1.0], [1.0, 1.0], 0xFF800000),
    ("e4m3_nan_in_a", E4M3, [0x7F, 1.0, 1.0, 1.0], [1.0, 1.0, 1.0, 1.0], 0.0),
    ("e4m3_negative_nan_in_b", E4M3, [1.0, 1.0, 1.0, 1.0], [1.0, 1.0, 0xFF, 1.0], 0.0),
    ("e4m3_nan_times_zero", E4M3, [0x7F, 0.0, 0.0, 0.0], [0.0, 0.0, 0.0, 0.0], 0.0),

    # Infinities that stay infinite
    ("inf_plus_inf", E5M2, [INF, -INF, 1.0, 0.0], [1.0, -1.0, 1.0, 0.0], INF),
    ("inf_acc_beside_finite", FP16, [1.0, 2.0], [3.0, 4.0], 0xFF800000),
    ("e4m3_largest_is_normal", E4M3, [448.0, -448.0, 448.0, 0x7E], [448.0, 448.0, 1.0, 0x7E], 0.0),

    # Signed zero results
    ("zero_exact_cancel", FP16, [1.0, 0.0], [-1.0, 0.0], 1.0),
    ("zero_exact_cancel_negative_acc", BF16, [1.5, 0.0], [2.0, 0.0], -3.0),
    ("zero_negative_zero_acc", E5M2, [-0.0, 0.0, -0.0, 0.0], [1.0, -1.0, -0.0, 0.0], NEG),
    ("zero_products_pairwise", E4M3, [1.5, -1.5, 3.0, 3.0], [2.0, 2.0, 0.5, -0.5], 0.0),
    ("zero_denormal_inputs", E4M3, [0x01, 0x81, 0x07, 0x03], [0x05, 0x02, 0x87, 0x44], NEG | 0x3),

    # Results just below and at the normal range
    ("below_normal_positive", BF16, [1.5 * 2.0 ** -64, 0.0], [1.25 * 2.0 ** -63, 0.0], 0.0),
    ("below_normal_negative", BF16, [-1.5 * 2.0 ** -64, 0.0], [1.25 * 2.0 ** -63, 0.0], 0.0),
    ("below_normal_by_one_step", BF16, [2.0 ** -75, 0.0], [-2.0 ** -74, 0.0], MIN32),
    ("below_normal_rounds_up", BF16, [2.0 ** -75, 0.0], [-2.0 ** -76, 0.0], MIN32),
    ("at_normal_products", BF16, [2.0 ** -63, 0.0], [2.0 ** -63, 0.0], 0.0),
    ("acc_smallest_normal_alone", FP16, [0.0, 0.0], [0.0, 0.0], NEG | MIN32),

    # Window edges and the sticky bit under negation
    ("window_acc_lsb_at_bottom", FP16, [1.0, 0.0], [1.0, 0.0], 0x35000001),
    ("window_acc_lsb_below_bottom", FP16, [1.0, 0.0], [1.0, 0.0], 0x34800001),
    ("sticky_negated", BF16, [1.0, 0.0], [1.0, 0.0], -1.5 * 2.0 ** -50),
    ("sticky_negated_near_ulp", BF16, [1.0, 0.0], [1.0, 0.0], -(2.0 ** -24 + 2.0 ** -47)),
    ("sticky_over_tie_up", FP16, [1.0, 0.0], [1.0, 0.0], 2.0 ** -24 + 2.0 ** -47),
    ("window_top_carry", E4M3, [240.0] * 4, [240.0] * 4, (2 - 2.0 ** -23) * 2.0 ** 14),
    ("window_top_carry_negative", E4M3, [-240.0] * 4, [240.0] * 4, -(2 - 2.0 ** -23) * 2.0 ** 14),
    ("acc_dominant_products_sticky", E5M2, [2.0 ** -16, 3.0 * 2.0 ** -16, 1.0, 0.0],
     [2.0 ** -14, 2.0 ** -14, 2.0 ** -10, 0.0], 2.0 ** 40),
]
