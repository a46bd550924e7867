# A B row address bit flipped for one cycle while the next pass's weights load
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3105

# Bit of the published address that is flipped
B_BIT = 0


# The flip lands on a B request that is granted in its own cycle on both
# builds. A request still waiting for its grant would change its address,
# which the request rule of the scratchpad checker flags on its own.
def build(t):
    address_common.run(t, "opf_b_addr", B_BIT, rows_before=370, cycles=1, tag=0x3105,
                       causes=["LOCKSTEP"])
