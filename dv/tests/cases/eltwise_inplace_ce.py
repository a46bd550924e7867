# Single-bit errors in words of A that an element-wise job reads and then overwrites
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eltwise_common import eltwise_case  # noqa: E402

SEED = 4420


def build(t):
    t.setup()
    ch = t.channels
    pixel = tm.chunk_bytes(ch + 7, tm.INT8)

    # (pixel, byte of the pixel, code bit, B resident, output format): a channel
    # word in the second tile, the padding word at the end of the last pixel, and
    # the first word of a pixel under INT4 output
    rounds = [
        (70, 8, 17, "spm", tm.INT8),
        (8 * 16 - 1, pixel - 8, 70, "dram", tm.INT8),
        (33, 0, 3, "spm", tm.INT4),
    ]
    for number, (index, offset, bit, b_where, ofmt) in enumerate(rounds):
        case = eltwise_case(t, 8, 16, ch + 7, tm.EW_ADD, sa=0x0180, sb=0x0100, za=0x03,
                            zb=0xF9, shift=9, ozp=0x01, ofmt=ofmt, a_where="spm",
                            b_where=b_where, c_where="over_a", tile=4, tag=0x4420 + number)
        d = case["job"]
        word = d.a_addr + (index // 16) * d.a_line + (index % 16) * d.a_pix + offset

        # The COPY of A stores the flip, and the job reads the word and then overwrites it.
        # They are rung in together because the alarm rises in the job, not in the COPY.
        t.clear_counters()
        t.inject("spm", word, bit)
        t.run_jobs(*case["pre"], d)
        if t.halted:
            raise ValueError("the model rejects job %#x" % d.tag)
        t.check_alarms()
        t.counter("ECC_CE", 1)
        t.counter("ECC_UE", 0, 0)
        t.clear_alarms()

        # the whole of A as the scratchpad holds it after the job
        t.run_jobs(*case["post"])
        t.expect(*case["expect"])
    t.finish()
