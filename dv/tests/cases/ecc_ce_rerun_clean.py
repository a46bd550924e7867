# A GEMM that corrects a word in every A and weight row leaves them all clean for its rerun
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from ecc_ce_row_writeback import again, check_clean  # noqa: E402

SEED = 4054


def build(t):
    t.setup(ring_size=128)
    ch = t.channels
    m, k = 24, 32

    # one chunk, one pass and one channel group, so each A and weight row is read once
    case = t.gemm_case(m, ch, k, a_where="spm", b_where="spm", tag=0x4f0)
    t.run_jobs(*case["pre"])
    job = case["job"]
    g = t.engine.geometry(job)
    if (g["a_pixel"], g["passes"], g["groups"], g["tile_rows"]) != (32, 1, 1, m):
        raise ValueError("the GEMM does not read each row once")
    a_load, b_load = case["pre"]
    rows = [(a_load.a_addr + 32 * n, job.a_addr + 32 * n) for n in range(m)]
    rows += [(b_load.a_addr + 32 * n, job.b_addr + 32 * n) for n in range(ch)]

    # One flipped code bit in one word of each row, taken by a COPY that
    # rewrites the row from DRAM. The engine raises ALARM_CE only when the
    # GEMM reads the words, so only DONE is cleared here.
    t.clear_counters()
    words = []
    for source, row in rows:
        word = row + 8 * int(t.rng.integers(4))
        bit = int(t.rng.integers(72))
        t.inject("spm", word, bit)
        t.submit(t.copy((source, 0), (row, 1), 32, tag=0x4f1))
        t.doorbell()
        t.act("WAITIRQ", 20000)
        t.wr("IRQ_STATUS", tm.IRQ_DONE, note="clear IRQ_STATUS")
        t.irq_status &= ~tm.IRQ_DONE
        t.rd("INJ_CTRL", 0, 1, note="injection taken")
        t.spm_peek(word, expect_code=t.spm_code(word) ^ 1 << bit, note="flipped %05x" % word)
        words.append(word)
    t.check_ring()
    t.counter("ECC_CE", 0, 0)

    # A port reads at most one row a cycle and each row holds one flipped
    # word, so the A rows and the weight rows each correct in cycles of their
    # own. ECC_CE is lower than the word count when A and B reads meet.
    t.run_jobs(job)
    t.check_alarms()
    t.counter("ECC_CE", max(m, ch), len(words))
    t.counter("ECC_UE", 0, 0)
    t.expect(*case["expect"])
    check_clean(t, words)

    # the same GEMM into a fresh output: nothing is left to correct
    t.clear_alarms()
    t.check_alarms()
    t.rd("IRQ_STATUS", 0)
    t.clear_counters()
    rerun = again(job, 0x4f2)
    out = t.alloc(case["expect"][1])
    t.poke(out, t.garbage(case["expect"][1]))
    rerun.set("c_addr", out)
    t.run_jobs(rerun)
    t.check_alarms()
    t.counter("ECC_CE", 0, 0)
    t.counter("ECC_UE", 0, 0)
    t.expect(out, case["expect"][1])
    t.finish()
