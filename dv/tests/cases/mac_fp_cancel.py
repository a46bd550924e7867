# Cancellation inside the window beside a cut term, the isolated term rule and
# its neighbours. Elements and incoming values given as Python floats are
# encoded to nearest, and every one below is exact; ints are raw codes and words.
from tad_fp import BF16, E4M3, E5M2, FP16, fp32_word

MAX32 = 0x7F7FFFFF
MIN32 = 0x00800000
NEG = 0x80000000

# c = 1 + 2^-4 + 2^-10 is (1 + 2^-5)^2, so one BF16 product is exactly -c
ROOT = 1 + 2.0 ** -5
C_ROOT = ROOT * ROOT
# Incoming values with all 24 significand bits set, far below the products
FULL = (2 - 2.0 ** -23)
ODD = 1 + 2.0 ** -23


def scaled(value, power):
    return value * 2.0 ** power


CASES = [
    # FP8: the products add up to zero and the incoming value is cut
    ("e4m3_pairs_acc_cut", E4M3, [1.5, -1.5, 3.0, -0.25], [2.0, 2.0, 0.5, 6.0], scaled(ODD, -80)),
    ("e4m3_pairs_acc_cut_negative", E4M3, [1.5, -1.5, 3.0, -0.25], [2.0, 2.0, 0.5, 6.0],
     -scaled(ODD, -80)),
    ("e4m3_three_to_one_acc_cut", E4M3, [1.0, 1.0, -1.0, 0.0], [1.0, 1.0, 2.0, 0.0],
     -scaled(FULL, -100)),
    ("e4m3_four_terms_acc_cut", E4M3, [3.0, 1.0, -2.0, 2.0], [1.0, 1.0, 1.0, -1.0],
     scaled(1.5, -95)),
    ("e4m3_largest_acc_whole_below", E4M3, [448.0, -448.0, 0.0, 0.0], [448.0, 448.0, 0.0, 0.0],
     scaled(1.0, -77)),
    ("e4m3_largest_acc_straddles", E4M3, [448.0, 448.0, 0.0, 0.0], [448.0, -448.0, 0.0, 0.0],
     -scaled(FULL, -60)),
    ("e5m2_largest_acc_cut", E5M2, [57344.0, -57344.0, 0.0, 0.0], [57344.0, 57344.0, 0.0, 0.0],
     scaled(1.5, -80)),
    ("e5m2_smallest_acc_straddles", E5M2, [2.0 ** -14, -(2.0 ** -14), 2.0 ** -14, 2.0 ** -14],
     [2.0 ** -14, 2.0 ** -14, -(2.0 ** -13), 2.0 ** -13], scaled(FULL, -100)),
    ("e5m2_smallest_acc_straddles_negative", E5M2, [2.0 ** -14, -(2.0 ** -14), 0.0, 0.0],
     [1.25 * 2.0 ** -14, 1.25 * 2.0 ** -14, 0.0, 0.0], -scaled(ODD, -99)),
    ("e5m2_acc_smallest_normal_cut", E5M2, [1.5, 1.5, 0.0, 0.0], [3.0, -3.0, 0.0, 0.0], MIN32),
    ("e5m2_acc_smallest_normal_cut_negative", E5M2, [1.5, 1.5, 0.0, 0.0], [3.0, -3.0, 0.0, 0.0],
     NEG | MIN32),

    # FP8: the products leave their smallest step and the incoming value is cut
    ("e4m3_near_acc_cut", E4M3, [448.0, -448.0, 2.0 ** -6, 0.0], [448.0, 448.0, 2.0 ** -6, 0.0],
     scaled(ODD, -70)),
    ("e4m3_near_acc_cut_negative", E4M3, [448.0, -448.0, 2.0 ** -6, 0.0],
     [448.0, 448.0, -(2.0 ** -6), 0.0], scaled(FULL, -72)),
    ("e5m2_near_acc_straddles", E5M2, [57344.0, -57344.0, 2.0 ** -14, 0.0],
     [57344.0, 57344.0, 1.25 * 2.0 ** -14, 0.0], -scaled(FULL, -50)),

    # BF16: c cancels one product and the other product is cut
    ("bf16_acc_cancels_p0_p1_cut", BF16, [ROOT, 2.0 ** -50], [-ROOT, 2.0 ** -50], C_ROOT),
    ("bf16_acc_cancels_p0_p1_cut_negative", BF16, [ROOT, 2.0 ** -50], [-ROOT, -(2.0 ** -50)],
     C_ROOT),
    ("bf16_acc_cancels_p1_p0_cut", BF16, [2.0 ** -50, ROOT], [2.0 ** -50, ROOT], -C_ROOT),
    ("bf16_acc_cancels_p1_p0_cut_negative", BF16, [-(2.0 ** -50), -ROOT], [2.0 ** -50, ROOT],
     C_ROOT),
    ("bf16_acc_cancels_p0_p1_straddles", BF16, [1.5, 1.0078125 * 2.0 ** -43],
     [-1.5, 1.0078125 * 2.0 ** -43], 2.25),
    ("bf16_acc_cancels_p0_p1_straddles_negative", BF16, [1.5, -1.9921875 * 2.0 ** -44],
     [-1.5, 1.9921875 * 2.0 ** -44], 2.25),
    ("bf16_acc_one_place_above_p0", BF16, [-1.5, 1.0], [1.5, scaled(1.0, -100)], 2.25),
    ("bf16_acc_one_place_above_p1", BF16, [scaled(1.5, -100), -1.9921875], [1.0, 1.9921875],
     1.9921875 * 1.9921875),
    ("bf16_acc_cancels_p0_p1_huge_gap", BF16, [2.0 ** 100, 2.0 ** -100], [-(2.0 ** 20), 2.0 ** -60],
     2.0 ** 120),
    ("bf16_acc_cancels_p1_p0_deep", BF16, [2.0 ** -120, 1.5], [2.0 ** -120, 1.75], -2.625),

    # BF16 and FP16: the products cancel and c is cut
    ("bf16_products_cancel_acc_cut", BF16, [1.5, -1.5], [2.0, 2.0], scaled(ODD, -100)),
    ("bf16_products_cancel_acc_cut_negative", BF16, [1.5, 3.0], [-2.0, 1.0], -scaled(FULL, -90)),
    ("bf16_products_one_place_apart_acc_cut", BF16, [1.5, -3.0], [1.5, 0.75], scaled(1.5, -100)),
    ("bf16_products_huge_acc_cut", BF16, [2.0 ** 120, -(2.0 ** 60)], [2.0 ** 20, 2.0 ** 80],
     -scaled(FULL, 40)),
    ("fp16_products_cancel_acc_cut", FP16, [1.5, -1.5], [2.0, 2.0], scaled(ODD, -100)),
    ("fp16_products_cancel_acc_cut_negative", FP16, [1.5, 3.0], [-2.0, 1.0], -scaled(FULL, -90)),
    ("fp16_products_one_place_apart_acc_cut", FP16, [1.5, -3.0], [1.5, 0.75], scaled(1.5, -100)),
    ("fp16_largest_acc_whole_below", FP16, [65504.0, -65504.0], [65504.0, 65504.0],
     scaled(1.0, -70)),
    ("fp16_largest_acc_straddles", FP16, [-65504.0, 65504.0], [65504.0, 65504.0],
     -scaled(FULL, -50)),
    ("fp16_smallest_acc_straddles", FP16, [2.0 ** -14, 2.0 ** -14], [2.0 ** -14, -(2.0 ** -14)],
     scaled(FULL, -100)),
    ("fp16_fine_products_acc_cut", FP16, [1.0009765625, -1.0009765625],
     [1.9990234375, 1.9990234375], -scaled(ODD, -95)),

    # Near cancellation: the window terms leave D = 2^(E-24), with a third term
    # that straddles the window's bottom, or c cut beside products that leave
    # their smallest step
    ("bf16_near_d_p1_straddles", BF16, [1.0, 1.0078125 * 2.0 ** -43], [1.0, 1.0078125 * 2.0 ** -43],
     -(1 - 2.0 ** -24)),
    ("bf16_near_d_p1_straddles_negative", BF16, [-1.0, -1.0078125 * 2.0 ** -43],
     [1.0, 1.0078125 * 2.0 ** -43], 1 - 2.0 ** -24),
    ("bf16_near_d_p0_straddles", BF16, [1.9921875 * 2.0 ** -44, 1.0],
     [-1.9921875 * 2.0 ** -44, 1.0], -(1 - 2.0 ** -24)),
    ("bf16_near_d_p1_whole_below", BF16, [1.0, 2.0 ** -60], [1.0, -(2.0 ** -60)],
     -(1 - 2.0 ** -24)),
    ("bf16_near_two_ulps_p1_straddles", BF16, [1.0, 1.0078125 * 2.0 ** -43],
     [1.0, -1.0078125 * 2.0 ** -43], -(1 - 2.0 ** -23)),
    ("fp16_near_products_acc_straddles", FP16, [1.0, -1.0009765625], [1.0, 0.9990234375],
     scaled(FULL, -80)),
    ("fp16_near_products_acc_straddles_negative", FP16, [-1.0, 1.0009765625], [1.0, 0.9990234375],
     -scaled(FULL, -80)),

    # Two terms cut, or one cut beside terms that do not cancel: the window sum
    ("bf16_two_cut_beside_acc", BF16, [2.0 ** -50, 1.5 * 2.0 ** -50], [2.0 ** -50, -(2.0 ** -50)],
     1.0),
    ("bf16_two_cut_products_cancel_each_other", BF16, [2.0 ** -50, 2.0 ** -50],
     [2.0 ** -50, -(2.0 ** -50)], 1.0),
    ("bf16_one_cut_no_cancel", BF16, [1.0, 2.0 ** -50], [-1.0, 2.0 ** -50], 1 + 2.0 ** -23),
    ("bf16_one_cut_same_sign_pair", BF16, [ROOT, 2.0 ** -50], [ROOT, 2.0 ** -50], C_ROOT),
    ("bf16_none_cut_exact_zero", BF16, [ROOT, 0.0], [-ROOT, 0.0], C_ROOT),
    ("e4m3_two_products_cut_under_acc", E4M3, [2.0 ** -6, 2.0 ** -6, 0.0, 0.0],
     [2.0 ** -6, -1.5 * 2.0 ** -6, 0.0, 0.0], 2.0 ** 100),

    # Results that flush or stay finite after the rule
    ("bf16_cut_product_flushes", BF16, [ROOT, 2.0 ** -64], [-ROOT, 2.0 ** -70], C_ROOT),
    ("bf16_cut_product_flushes_negative", BF16, [ROOT, -(2.0 ** -64)], [-ROOT, 2.0 ** -70],
     C_ROOT),
    ("bf16_cut_product_just_below_normal", BF16, [1.5 * 2.0 ** -64, 1.0], [1.25 * 2.0 ** -63, 1.0],
     -1.0),
    ("bf16_cut_product_smallest_normal", BF16, [2.0 ** -63, 1.0], [2.0 ** -63, 1.0], -1.0),
    ("bf16_cut_product_smallest_normal_negative", BF16, [1.0, 2.0 ** -63], [1.0, -(2.0 ** -63)],
     -1.0),
    ("bf16_largest_acc_under_huge_products", BF16, [2.0 ** 127, -(2.0 ** 127)],
     [2.0 ** 127, 2.0 ** 127], MAX32),
    ("bf16_largest_acc_under_huge_products_negative", BF16, [2.0 ** 127, 2.0 ** 127],
     [-(2.0 ** 127), 2.0 ** 127], NEG | MAX32),
    ("bf16_smallest_acc_under_huge_products", BF16, [2.0 ** 127, -(2.0 ** 127)],
     [2.0 ** 127, 2.0 ** 127], NEG | MIN32),
    ("bf16_overflowing_products_cancel", BF16, [1.9921875 * 2.0 ** 127, -1.9921875 * 2.0 ** 127],
     [1.5 * 2.0 ** 100, 1.5 * 2.0 ** 100], 1.5 * 2.0 ** 127),

    # The motivating row with each sign of the cut product and of the pair
    ("bf16_cut_product_positive", BF16, [ROOT, 2.0 ** -50], [-ROOT, 2.0 ** -50],
     fp32_word(C_ROOT)),
    ("bf16_cut_product_negative_pair_flipped", BF16, [-ROOT, -(2.0 ** -50)], [-ROOT, 2.0 ** -50],
     fp32_word(-C_ROOT)),
]
