# All four scratchpad ports on one bank pair while corrected write-backs wait for it
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from contention_common import (A_LINE, A_PIX, SIDE, check_grants, contention_case,  # noqa: E402
                               copy_out)

SEED = 5160

# Each input pixel is loaded by a COPY of its own with a single-bit error
# injected, so the job's A reads queue corrected write-backs on pair 0. With
# the read ports busy, the queued write-backs hold the reads until the queue
# is empty, which the cover counts. Each flipped word gives one chance, so the
# job runs in rounds with memory settings of their own. The loads run at a short latency to keep the
# rounds short.
#
# On the large build a group's B load is longer than a pass of 64 rows, so
# with 32 input channels the passes wait for B and the A stream leaves gaps
# in which the other ports are granted. Its input has 64 channels instead,
# and the passes of the second chunk, off pair 0, give the DMA that time.
ROUNDS = ((40, 0), (60, 32), (40, 64), (80, 0), (40, 16), (50, 0), (40, 48), (60, 0), (40, 0),
          (40, 24), (45, 0), (40, 40))
LOAD_LATENCY = 8
IN_C = {"small": 32, "large": 64}
ROUND_COUNT = {"small": 12, "large": 8}


def build(t):
    t.setup(ring_size=1024)
    tag = 0x5160
    for number, (latency, backpressure) in enumerate(ROUNDS[:ROUND_COUNT[t.build]]):
        case = contention_case(t, tag, number, IN_C[t.build])
        pixel_bytes = case["in_c"]

        # The flipped words are found by the job's reads, not by the loads,
        # so ALARM_CE is expected only once the job has run.
        t.memcfg(latency=LOAD_LATENCY, seed=number + 1)
        for pixel in range(SIDE * SIDE):
            ih, iw = divmod(pixel, SIDE)
            spm = ih * A_LINE + iw * A_PIX
            t.inject("spm", spm + 8 * (pixel % 4), pixel % 64)
            t.submit(t.copy((case["a_dram"] + pixel_bytes * pixel, 0), (spm, 1), pixel_bytes,
                            tag=tag + 1))
            t.doorbell()
            t.act("WAITIRQ", 20000)
            t.wr("IRQ_STATUS", tm.IRQ_DONE, note="clear IRQ_STATUS")
            t.irq_status &= ~tm.IRQ_DONE
        t.check_ring()

        t.memcfg(latency=latency, bp_r=backpressure, seed=number + 1)
        t.clear_counters()
        t.run_jobs(case["job"])
        t.check_alarms()
        t.counter("ECC_CE", SIDE * SIDE)
        t.counter("ECC_UE", 0, 0)
        t.clear_alarms()
        copy_out(t, case, tag + 2)
        check_grants(t, (0b0000,), 0, "after round %d" % number)
        tag += 0x10
    t.act("COVER", 3, 0, 1, note="read requests held for the write-back queue")
    t.finish()
