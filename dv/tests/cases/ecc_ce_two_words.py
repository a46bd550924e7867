# Two corrected words in one A row: one read corrects both and writes both back
import tad_model as tm

SEED = 1214


def build(t):
    t.setup()
    ch = t.channels
    m, k = 64, 32
    pixel = tm.chunk_bytes(k, tm.INT8)

    # one K pass and one channel group, so each A row is read once
    case = t.gemm_case(m, ch, k, a_where="spm", b_where="spm", tag=0xD10)
    a_spm = case["job"].a_addr
    t.run_jobs(*case["pre"])

    # One flip in a word of each 16-byte half of row 21, each taken by a COPY
    # from the A operand in DRAM: the whole row first, then only its first
    # half, which leaves the second half and its flip as they were. The flips
    # are found by the GEMM's read, so ALARM_CE is expected only after it.
    row = 21
    a_dram = t.put_rows(case["a"], tm.INT8, pixel)
    t.clear_counters()
    for word, bit, length in ((3, 66, pixel), (1, 40, 16)):
        t.inject("spm", a_spm + row * pixel + 8 * word, bit)
        t.submit(t.copy((a_dram + row * pixel, 0), (a_spm + row * pixel, 1), length,
                        dst_line=pixel, dst_plane=pixel, tag=0xD11 + word))
        t.doorbell()
        t.act("WAITIRQ", 20000)
        t.wr("IRQ_STATUS", tm.IRQ_DONE, note="clear IRQ_STATUS")
        t.irq_status &= ~tm.IRQ_DONE
    t.check_ring()
    t.run_jobs(case["job"])
    t.check_alarms()
    t.counter("ECC_CE", 1, 1)
    t.counter("ECC_UE", 0, 0)
    t.expect(*case["expect"])
    t.clear_alarms()

    # both words were written back, so reading the row again corrects nothing
    out = t.alloc(pixel)
    t.poke(out, t.garbage(pixel))
    t.run_jobs(t.copy((a_spm + row * pixel, 1), (out, 0), pixel, tag=0xD13))
    t.check_alarms()
    t.counter("ECC_CE", 1, 1)
    t.expect(out, pixel)
    t.finish()
