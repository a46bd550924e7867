# Upset of u_cmd.u_check.tad_cmd_chk_c_line bit 3, 253 cycles after the doorbell
# of the gemm_bf16 job (upset campaign run 192: silent)
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import upset_common  # noqa: E402

SEED = upset_common.SEED
SITE = "u_cmd.u_check.tad_cmd_chk_c_line"


def build(t):
    upset_common.build(t, "gemm_bf16", SITE, bit=3, delay=253, limit=60000)
