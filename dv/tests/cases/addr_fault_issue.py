# An upset of the accumulator row index of the issue control in mid-job
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import address_common  # noqa: E402

SEED = 3104

# Bit of the row index register that is upset
ROW_IDX_BIT = 0


# The register takes the row counter again in the next cycle, so the pair is
# back in step after the abort and the retry needs no reset.
def build(t):
    address_common.run(t, "opf_issue_idx", ROW_IDX_BIT, rows_before=300, cycles=1, tag=0x3104,
                       mode="upset", causes=["LOCKSTEP"])
