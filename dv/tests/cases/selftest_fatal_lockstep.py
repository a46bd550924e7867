# Self-tests started soon after a lockstep mismatch in an abort drain made
# the engine fatal, with the aborted GEMM's rows still in the array, against
# one started long after
import tad_model as tm

SEED = 4401

# The issue row index is compared in every cycle and takes the row counter
# again in the next one, so an upset a few cycles into the drain is a
# mismatch during the abort and leaves the pair in step afterwards.
SITE = "opf_issue_idx"
UPSET_DELAY = 2

# Cycles from the response to CTRL.ABORT to the CTRL.SELFTEST write. The
# engine is fatal and the job ended about 8 cycles after the response, and
# the array still holds rows of the job then. The first ten writes fall
# within 100 cycles of the rise of alarm_ue, and the last one long after
# every row has left.
STARTS = (10, 14, 18, 24, 32, 40, 48, 56, 64, 80, 3000)

# Counters kept before the abort, and how much each may rise: the upset is
# one cycle of lockstep mismatch
KEPT = {"ECC_CE": 0, "ECC_UE": 0, "RESIDUE": 0, "TRANSPORT": 0, "LOCKSTEP": 1}

# Self-test length (interface, Self-test), one cycle shorter when the last
# scratchpad access of a job's DMA wrote data read from DRAM
SELFTEST_CYCLES = {"large": (1132, 1133), "small": (1070, 1071)}


def one_round(t, number, start, case):
    tag = 0x4410 + number
    if number:
        t.reset(engine_only=True)
    t.setup()
    t.memcfg(latency=60, seed=number + 1)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.act("NOTE", number, note="round %d, self-test %d cycles after the abort" % (number, start))
    t.run_jobs(*case["pre"])
    t.wr("IRQ_ENABLE", tm.IRQ_STDONE, note="irq for the self-test end alone")

    job = tm.Descriptor(**dict(case["job"].f, tag=tag))
    index, = t.submit(job)
    t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
    t.wait_event("desc", 1, timeout=20000)
    t.wait(400)
    t.rd("STATUS", tm.ST_BUSY, tm.ST_BUSY | tm.ST_ABORTING, note="rows streaming")

    for name in KEPT:
        t.act("CNTKEEP", tm.COUNTERS.index(name))
    t.fault(SITE, 0, trigger="aborting", delay=UPSET_DELAY)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    t.wait(start)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    t.alarm |= tm.ALM_UE | tm.ALM_LOCKSTEP
    t.irq_status |= tm.IRQ_ALARM_UE | tm.IRQ_FATAL
    t.fatal = True
    t.err_info = tm.CAUSE["LOCKSTEP"] | tm.ERRI_VALID | tm.ERRI_OVERFLOW | index << 16
    t.err = ("safety", None, None)

    # the same length, result, alarms, log and counters in every round
    low, high = SELFTEST_CYCLES[t.build]
    t.act("STWAIT", 3 | low << 16, tm.ST_STDONE, tm.ST_STDONE, high, note="self-test length")
    t.irq_status |= tm.IRQ_STDONE
    t.rd("IRQ_STATUS", t.irq_status)
    done = tm.ST_STDONE | tm.ST_STPASS | tm.ST_HALTED | tm.ST_FATAL
    t.rd("STATUS", done, done | tm.ST_BUSY, note="passed, fatal")
    t.rd("SELFTEST_FIRED", tm.FIRED_REACHED)
    t.check_alarms()
    for name, rise in KEPT.items():
        t.act("CNTREL", tm.COUNTERS.index(name), rise, rise, note=name)
    t.check_ring()
    t.fault_off(SITE)
    drained = tm.ST_FATAL | tm.ST_DRAINED
    t.act("POLL", tm.CSR["STATUS"], drained, drained, 20000, note="drained")
    t.act("MEMIDLE")


def build(t):
    ch = t.channels
    t.act("ZEROSTRB", 1, note="the drain may send empty strobes")
    case = t.gemm_case(1024, ch, 64, a_where="spm", b_where="spm", tile=128, tag=0x4400)
    for number, start in enumerate(STARTS):
        one_round(t, number, start, case)
    t.finish()
