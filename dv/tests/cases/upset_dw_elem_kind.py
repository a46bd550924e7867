# Upset of u_ppu.g_elem[3].u_elem.tad_ppu_elem_kind_s2 bit 1, 1503 cycles after the doorbell
# of the dwconv job (upset campaign run 52: silent)
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import upset_common  # noqa: E402

SEED = upset_common.SEED
SITE = "u_ppu.g_elem[3].u_elem.tad_ppu_elem_kind_s2"


def build(t):
    upset_common.build(t, "dwconv", SITE, bit=1, delay=1503, limit=60000)
