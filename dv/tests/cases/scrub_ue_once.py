# Uncorrectable words found by the scrub: one report each, the log and the recovery
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import scrub_ue_common as common  # noqa: E402

SEED = 6501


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
    m, k = 256, 128
    case = t.gemm_case(m, ch, k, b_where="spm", tile=128, tag=0x6500)
    job = case["job"]
    t.run_jobs(*case["pre"])
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")

    # U1 and U3 are free words above the weights, U2 is a weight word
    free = t.spm_next // 32 + 4
    u1 = free * 32 + 16
    u2 = job.b_addr + 9 * 32 + 8
    u3 = (free + 40) * 32 + 24
    source = t.alloc(32)
    t.poke(source, t.garbage(32))

    # U1 reported while a job runs, and the job ends as usual
    t.spm_flip(u1, 3, 40)
    t.clear_counters()
    t.submit(job)
    t.doorbell()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_BUSY, tm.ST_BUSY, 20000, note="job running")
    t.scrub(enable=1, interval=1)
    common.wait_reports(t, 1)
    t.rd("STATUS", tm.ST_BUSY, tm.ST_BUSY | tm.ST_HALTED, note="job still running")
    t.act("IRQPIN", 1)
    common.passed(t)
    t.wait_irq()
    t.check_ring()
    t.check_alarms()
    t.counter("ECC_UE", 0, 0)
    t.rd("ERR_INFO", 0, tm.ERRI_VALID)
    t.clear_alarms()

    # and never again over two more sweeps
    common.wait_sweeps(t, 3)
    for _ in range(3):
        t.scrub_sweep()
    t.check_scrub()
    t.check_alarms()
    t.rd("IRQ_STATUS", 0)

    # U2 is reported while ADDR keeps U1
    t.spm_flip(u2, 0, 71)
    common.wait_reports(t, 2)
    common.passed(t)
    common.check_report(t)

    # After a VALID clear ADDR stays, and the next report takes it
    t.scrub_clear_ue()
    t.rd("SCRUB_UE", t.scrub_ue_reg)
    t.spm_flip(u3, 10, 20)
    common.wait_reports(t, 3)
    common.passed(t)
    common.check_report(t)

    # A port write to U1 takes it out of the table, so it is reported again
    t.run_jobs(t.copy((source, 0), (u1 // 32 * 32, 1), 32, tag=0x6501))
    t.spm_peek(u1, expect_code=t.spm_code(u1))
    t.scrub_clear_ue()
    t.spm_flip(u1, 5, 6)
    common.wait_reports(t, 4)
    common.passed(t)
    common.check_report(t)

    # A job that reads U2 ends with ECC_UE
    t.run_jobs(*again([job], 0x6510))
    t.check_alarms()
    t.counter("ECC_UE", 1)

    # Recovery: log read and cleared, weights loaded again, the job run again
    t.scrub_clear_ue()
    t.clear_alarms()
    t.clear_err()
    t.skip_resume()
    t.run_jobs(*again(case["pre"] + [job], 0x6520))
    t.check_alarms()
    t.rd("SCRUB_UE", t.scrub_ue_reg)
    t.counter("SCRUB_UE", t.scrub_ue_count, t.scrub_ue_count)
    t.expect(*case["expect"])
    t.finish()
