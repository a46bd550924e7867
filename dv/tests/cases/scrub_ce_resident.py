# Single-bit errors in resident tensors and free words, corrected by one sweep
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import scrub_ue_common as common  # noqa: E402

SEED = 6301


def again(descs, tag):
    copies = []
    for number, d in enumerate(descs):
        copy = tm.Descriptor(**d.f)
        copy.set("tag", tag + number)
        copies.append(copy)
    return copies


def build(t):
    t.setup()
    ch = t.channels
    m, k = 96, 64
    pixel = tm.chunk_bytes(k, tm.INT8)
    case = t.gemm_case(m, ch, k, a_where="spm", b_where="spm", c_where="spm", tile=64,
                       tag=0x6300)
    job = case["job"]
    t.run_jobs(*case["pre"], job, *case["post"])
    t.check_alarms()

    # Words of the weights, parameters and activations, two of them in one
    # row, and free words in the middle and the last row of the scratchpad
    weights = job.b_addr
    params = weights + ch * pixel
    free = (t.spm_next + t.stage_low) // 2 // 32 * 32
    last = t.spm_bytes - 32
    planted = [
        (weights, 0),
        (weights + 3 * 32 + 8, 63),
        (weights + 7 * 32 + 16, 64),
        (weights + 7 * 32 + 24, 71),
        (params + 8, 33),
        (job.a_addr + 40 * pixel + 8, 20),
        (free + 24, 45),
        (last, 7),
    ]
    for addr, bit in planted:
        t.spm_flip(addr, bit)

    # one sweep at the fastest rate
    t.clear_counters()
    t.scrub(enable=1, interval=1)
    common.wait_sweeps(t, 1)
    common.stop(t)
    t.scrub_sweep()
    t.check_scrub()
    common.check_reads(t)
    t.counter("ECC_CE", 0, 0)
    t.counter("ECC_UE", 0, 0)
    t.check_alarms()
    t.rd("IRQ_STATUS", 0)
    for addr, _ in planted:
        t.spm_peek(addr, expect_code=t.spm_code(addr))

    # the same job on the corrected tensors, with the scrub running
    t.scrub(enable=1, interval=1)
    t.run_jobs(*again([job] + case["post"], 0x6310))
    t.check_alarms()
    t.counter("ECC_CE", 0, 0)
    t.counter("ECC_UE", 0, 0)
    t.counter("SCRUB_CE", len(planted), len(planted))
    t.counter("SCRUB_UE", 0, 0)
    t.expect(*case["expect"])
    t.finish()
