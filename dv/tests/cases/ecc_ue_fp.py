# A double-bit error in a BF16 operand ends the job, and the next float job is right
import tad_model as tm

SEED = 1116


def build(t):
    t.setup()
    ch = t.channels
    m, k = 160, 64
    pixel = tm.chunk_bytes(k, tm.BF16)

    # the A word of pixel 120 (second tile) is written with two flips
    case = t.gemm_case(m, ch, k, afmt=tm.BF16, ofmt=tm.BF16, a_where="spm", tile=64, tag=0xF00)
    word = case["job"].a_addr + 120 * pixel + 40
    t.inject("spm", word, 9, 50)
    t.run_jobs(*case["pre"])
    t.run_jobs(case["job"])
    assert t.last_cause == tm.CAUSE["ECC_UE"], t.last_cause
    t.check_alarms()
    t.counter("ECC_UE", 1)
    t.clear_alarms()
    t.clear_err()
    t.skip_resume()

    # the operand is loaded again, and the job runs in full
    again = [tm.Descriptor(**d.f) for d in case["pre"] + [case["job"]]]
    for d in again:
        d.set("tag", d.tag + 1)
    t.run_jobs(*again)
    assert t.last_cause == 0, t.last_cause
    t.check_alarms()
    t.expect(*case["expect"])

    # accumulator: row 20 of channel 5 in an FP16 job of three passes, then a clean E4M3 job
    case = t.gemm_case(m, ch, 40, afmt=tm.FP16, ofmt=tm.FP32, tile=64, tag=0xF10)
    t.inject("acc", 20 | 5 << 8, 3, 31)
    t.run_jobs(case["job"])
    assert t.last_cause == tm.CAUSE["ECC_UE"], t.last_cause
    t.check_alarms()
    t.clear_alarms()
    t.clear_err()
    t.skip_resume()
    case = t.gemm_case(96, ch + 4, 80, afmt=tm.E4M3, ofmt=tm.E5M2, fsat=1, tile=48, tag=0xF11)
    t.run_jobs(case["job"])
    t.check_alarms()
    t.expect(*case["expect"])
    t.finish()
