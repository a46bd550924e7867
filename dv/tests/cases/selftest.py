# The start-up self-test after reset and again from CTRL.SELFTEST
import tad_model as tm

SEED = 2601

# Fired bits of a passing self-test: one per checker and lockstep comparator
FIRED_ALL = 0xFFFFFFFF
SELFTEST_FIRED = 0x048


def passes(t):
    t.rd("STATUS", tm.ST_STDONE | tm.ST_STPASS, tm.ST_STDONE | tm.ST_STPASS)
    t.rd(SELFTEST_FIRED, FIRED_ALL, note="SELFTEST_FIRED")
    t.check_alarms()
    t.counter("RESIDUE", 0, 0)
    t.counter("TRANSPORT", 0, 0)
    t.counter("LOCKSTEP", 0, 0)


def start(t):
    """Runs the self-test from CTRL and times it to the STDONE interrupt."""
    t.wr("IRQ_ENABLE", t.irq_enable | tm.IRQ_STDONE)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    t.act("STWAIT", 3, tm.ST_STDONE, tm.ST_STDONE, 100000, note="self-test from CTRL")
    t.rd("IRQ_STATUS", tm.IRQ_STDONE, tm.IRQ_STDONE)
    t.wr("IRQ_STATUS", tm.IRQ_STDONE, note="clear STDONE")
    t.wr("IRQ_ENABLE", t.irq_enable)


def build(t):
    # first action after reset: time the start-up run
    t.act("STWAIT", 0, tm.ST_STDONE, tm.ST_STDONE, 100000, note="start-up self-test")
    t.setup()
    passes(t)

    # again from the register, twice, with a job between the runs
    t.memcfg(latency=40)
    ch = t.channels
    for run in range(2):
        start(t)
        passes(t)
        case = t.gemm_case(128, ch, 96, tile=64, tag=0x2610 + run)
        t.run_jobs(case["job"])
        t.check_alarms()
        t.expect(*case["expect"])
    t.finish()
