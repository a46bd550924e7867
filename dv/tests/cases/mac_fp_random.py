# Random float stage vectors: one seed and count per element format
from tad_fp import BF16, E4M3, E5M2, FP16

SEEDS = {E4M3: 7301, E5M2: 7302, BF16: 7303, FP16: 7304}
COUNT = 3000
ORDER_SEED = 7300

# Rows of terms that cancel beside one far below them, per format
ISOLATED_COUNT = 600
ISOLATED_SEED_OFFSET = 200

# Rows of the eight-stage array per format, each over 32 channels
ARRAY_ROWS = 12
ARRAY_SEED_OFFSET = 100
