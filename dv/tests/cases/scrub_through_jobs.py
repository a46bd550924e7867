# Scrub at INTERVAL 1 through a resident GEMM, an abort, the halted ring and a self-test
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from scrub_common import rate  # noqa: E402

SEED = 3103

# Self-test from the CTRL.SELFTEST write to the rise of irq (interface, Self-test)
SELFTEST_CYCLES = {"large": 1133, "small": 1071}


def build(t):
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.memcfg(latency=60)
    ch = t.channels
    rows = t.scrub_rows
    busy = t.counter_addr("BUSY")

    # resident operands, loaded and then run once with the scrub off
    case = t.gemm_case(256, ch, 64, a_where="spm", b_where="spm", tile=128, tag=0x3100)
    t.run_jobs(*case["pre"])
    t.rd_at(None, busy, keep=6)
    t.run_jobs(case["job"])
    t.rd_at(None, busy, since=6, keep_rise=True, note="BUSY cycles without the scrub")
    t.rd_at(None, busy, keep=7)
    t.expect(*case["expect"])

    # the same job with the scrub at its fastest takes exactly as long
    period = t.scrub(enable=1, interval=1)
    rate(t, period, note=", scrub running")
    again = t.gemm(256, ch, 64, (case["job"].a_addr, 1), (case["job"].b_addr, 1),
                   (case["job"].c_addr, 0), tile=128, tag=0x3101)
    t.run_jobs(again)
    t.rd_at(None, busy, since=7, offset_from=6, low=0, high=0, note="BUSY cycles with the scrub")
    t.rd_at(None, "SCRUB_ROW", since=0, low=1, high=rows - 1, modulo=rows, keep=0,
            note="scrub went on through the job")
    t.rd_at(None, t.counter_addr("SCRUB_READS"), low=50, high=0xFFFFFFFF)

    # an abort mid-job ends it with ABORT, and the scrub goes on through the drain
    long = t.gemm_case(1024, ch, 32, a_where="spm", b_where="spm", tile=32, tag=0x3102)
    t.run_jobs(*long["pre"])
    t.memcfg(latency=150, bp_aw=128, bp_w=192, bp_b=128, seed=3)
    index, = t.submit(long["job"])
    t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
    t.wait(2000)
    t.act("MEMBUSY", 2, note="writes outstanding")
    t.rd_at(None, "SCRUB_ROW", keep=0)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    t.wait_irq()
    t.check_ring()
    t.rd_at(None, "SCRUB_ROW", since=0, low=1, high=rows - 1, modulo=rows, keep=0,
            note="scrub went on through the abort")

    # halted after the failed job, the scrub keeps its full rate
    t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED | tm.ST_BUSY)
    rate(t, period, note=", halted")
    t.clear_err()
    t.clear_alarms()

    # RESUME runs the aborted job again in full
    t.memcfg(latency=60)
    t.resume()
    t.wait_irq()
    t.check_ring()
    t.expect(*long["expect"])

    # a self-test from CTRL holds the scrub and keeps its own length
    t.wr("IRQ_ENABLE", tm.IRQ_STDONE)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    t.mark()
    t.rd_at(20, "SCRUB_ROW", keep=0, note="self-test running")
    t.rd_at(600, "SCRUB_ROW", since=0, low=0, modulo=rows, keep=0, note="held in the self-test")
    length = SELFTEST_CYCLES[t.build]
    t.act("STWAIT", 3 | length << 16, tm.ST_STDONE, tm.ST_STDONE, length,
          note="self-test length with the scrub on")
    t.rd_at(None, "SCRUB_ROW", since=0, low=0, high=32 // period + 1, modulo=rows,
            note="resumes at NEXT after the self-test")
    t.rd("STATUS", tm.ST_STDONE | tm.ST_STPASS, tm.ST_STDONE | tm.ST_STPASS)
    t.rd("IRQ_STATUS", tm.IRQ_STDONE)
    t.wr("IRQ_STATUS", tm.IRQ_STDONE, note="clear IRQ_STATUS")
    t.wr("IRQ_ENABLE", t.irq_enable)
    rate(t, period, note=", after the self-test")

    # nothing found, nothing counted
    t.check_alarms()
    for name in ("ECC_CE", "ECC_UE", "SCRUB_CE", "SCRUB_UE"):
        t.counter(name, 0, 0)
    t.rd("SCRUB_UE", 0)
    t.finish()
