# Single-bit errors: results stay right, alarm_ce rises, the word is corrected
import tad_model as tm

SEED = 1212


def build(t):
    t.setup()
    ch = t.channels
    m, k = 160, 64
    pixel = tm.chunk_bytes(k, tm.INT8)

    case = t.gemm_case(m, ch, k, a_where="spm", tile=64, tag=0xD00)
    word = case["job"].a_addr + 100 * pixel + 16
    t.clear_counters()
    t.inject("spm", word, 17)
    t.run_jobs(*case["pre"], case["job"])
    t.check_alarms()
    t.counter("ECC_CE", 1)
    t.counter("ECC_UE", 0, 0)
    t.expect(*case["expect"])

    # read the operand back out: the flipped word must come back corrected
    a_copy = t.alloc(m * pixel)
    t.poke(a_copy, t.garbage(m * pixel))
    t.run_jobs(t.copy((case["job"].a_addr, 1), (a_copy, 0), m * pixel, tag=0xD01))
    t.expect(a_copy, m * pixel)
    t.clear_alarms()

    # accumulator: a single flip in a middle-pass value
    case = t.gemm_case(m, ch, k, tile=64, tag=0xD02)
    t.inject("acc", 33 | 7 << 8, 12)
    t.run_jobs(case["job"])
    t.check_alarms()
    t.clear_alarms()
    t.expect(*case["expect"])
    t.finish()
