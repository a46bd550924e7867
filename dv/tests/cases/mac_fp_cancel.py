# Exact cancellation inside the window with the only surviving term below it.
# c = 1 + 2^-4 + 2^-10 is (1 + 2^-5)^2, so one BF16 product is exactly -c; the
# exact sum is 2^-100 but the stage returns the sticky bit at 2^-44.
from tad_fp import BF16, fp32_word

C_ROOT = 1 + 2.0 ** -5
TINY_ROOT = 2.0 ** -50

CASES = [
    ("mac_fp_cancel", BF16, [C_ROOT, TINY_ROOT], [-C_ROOT, TINY_ROOT], fp32_word(C_ROOT * C_ROOT)),
]
