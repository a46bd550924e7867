# 28x28x32 to 64 channels, 3x3, stride 1, pad 1, every tensor in DRAM: utilization and C bursts
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from conv_common import conv_case  # noqa: E402

SEED = 2864

# The testbench checks the write-burst histogram under this action code
# (arguments: burst length in beats, least share of all write bursts in percent).
WRBURSTS = 24


def build(t):
    if "WRBURSTS" in tm.ACTIONS:
        code = tm.ACTIONS["WRBURSTS"]
    elif WRBURSTS in tm.ACTIONS.values():
        raise ValueError("action code %d is taken by another action" % WRBURSTS)
    else:
        code = WRBURSTS

    t.setup()
    t.memcfg(latency=150, bp_aw=64, bp_w=64, bp_b=64, bp_ar=64, bp_r=64, seed=2864)
    in_h = in_w = 28
    in_c, out_c = 32, 64
    case = conv_case(t, in_h, in_w, in_c, out_c, pad=(1, 1, 1, 1), tile=7,
                     staging={"b_all": True}, tag=0xe00)
    g = t.engine.geometry(case["job"])

    t.clear_counters()
    t.run_jobs(case["job"])
    if t.halted:
        raise ValueError("the model rejects the job: %s" % tm.CAUSES[t.last_cause])
    rows = in_h * in_w * 9 * g["chunks"] * g["groups"]
    t.act("MEASURE", rows, 75, note="utilization")
    t.expect(*case["expect"])

    # B once, and each input row at most once per tile that reaches it
    a_row = in_w * g["a_pixel"]
    b_bytes = g["groups"] * g["group_bytes"]
    tiles = in_h // 7
    t.counter("DMA_RD_BYTES", b_bytes + (in_h + 2 * (tiles - 1)) * a_row,
              b_bytes + tiles * 9 * a_row + 128)
    out_bytes = in_h * in_w * case["out_pixel"]
    t.counter("DMA_WR_BYTES", out_bytes, out_bytes)
    t.counter("JOBS", 1, 1)

    # Every C tile is one contiguous run in DRAM, which splits into 96 bursts
    # of 32 beats and 4 of 16 at 4 KiB pages; lines sent one by one would fall
    # well under the limit.
    t.act("MEMCHK")
    t.actions.append((code, [32, 90, 0, 0], "WRBURSTS", "32-beat write bursts, percent"))
    t.act("END")
