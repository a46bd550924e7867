# Upset of u_spm.u_scrub.tad_spm_scrub_wb_mask bit 3, 593 cycles after the doorbell
# of the conv_int8_pad job (run 22 of the scrub control campaign at seed 3: detected)
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import upset_common  # noqa: E402

SEED = upset_common.SEED
SITE = "u_spm.u_scrub.tad_spm_scrub_wb_mask"


def build(t):
    upset_common.build(t, "conv_int8_pad", SITE, bit=3, delay=593, limit=60000)
