# Double-bit errors injected into an operand word and an accumulator word
import tad_model as tm

SEED = 1111


def build(t):
    t.setup()
    ch = t.channels
    m, k = 192, 64
    pixel = tm.chunk_bytes(k, tm.INT8)

    # scratchpad: the A word of pixel 150 (third tile) is written with two flips
    case = t.gemm_case(m, ch, k, a_where="spm", tile=64, tag=0xC00)
    word = case["job"].a_addr + 150 * pixel + 8
    t.inject("spm", word, 5, 61)
    t.run_jobs(*case["pre"])
    t.run_jobs(case["job"])
    t.check_alarms()
    t.counter("ECC_UE", 1)
    t.clear_alarms()
    t.clear_err()
    t.skip_resume()

    # the operand is loaded again, so the next job is right
    again = [tm.Descriptor(**d.f) for d in case["pre"] + [case["job"]]]
    for d in again:
        d.set("tag", d.tag + 1)
    t.run_jobs(*again)
    t.check_alarms()
    t.expect(*case["expect"])

    # accumulator: row 10 of channel 3, written by the first of two K passes
    case = t.gemm_case(m, ch, k, tile=64, tag=0xC10)
    t.inject("acc", 10 | 3 << 8, 2, 30)
    t.run_jobs(case["job"])
    t.check_alarms()
    t.clear_alarms()
    t.clear_err()
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.expect(*case["expect"])
    t.finish()
