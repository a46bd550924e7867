# An upset of the A row address register of the operand stager in mid-job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3101

# Bit of the published address register that is upset
OPF_A_BIT = 0


def build(t):
    address_common.run(t, "opf_a_addr", OPF_A_BIT, rows_before=300, cycles=1, tag=0x3101,
                       mode="upset", reset_before_retry=True)
