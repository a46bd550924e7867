# A B row address bit flipped for 64 cycles while the next pass's weights load
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3105

# Bit of the published address that is flipped
B_BIT = 0


def build(t):
    address_common.run(t, "opf_b_addr", B_BIT, rows_before=300, cycles=64, tag=0x3105,
                       reset_before_retry=True, causes=["LOCKSTEP"])
