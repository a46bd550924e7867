# The start-up self-test, and runs from CTRL.SELFTEST around jobs
import tad_model as tm

SEED = 2601


def start(t, status=tm.IRQ_STDONE):
    """Runs the self-test from CTRL with only STDONE enabled, so irq rises
    when it ends."""
    t.wr("IRQ_ENABLE", tm.IRQ_STDONE)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    t.act("STWAIT", 3, tm.ST_STDONE, tm.ST_STDONE, 5000, note="self-test from CTRL")
    t.rd("IRQ_STATUS", status)
    t.wr("IRQ_STATUS", status, note="clear IRQ_STATUS")
    t.wr("IRQ_ENABLE", t.irq_enable)


def passed(t):
    t.rd("STATUS", tm.ST_STDONE | tm.ST_STPASS, tm.ST_STDONE | tm.ST_STPASS | tm.ST_HALTED)
    t.rd("SELFTEST_FIRED", tm.FIRED_REACHED)
    t.check_alarms()
    for name in ("ECC_UE", "RESIDUE", "TRANSPORT", "LOCKSTEP"):
        t.counter(name, 0, 0)


def build(t):
    # first action after reset, so the start-up run is timed from the release
    t.act("STWAIT", 0, tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.rd("IRQ_STATUS", 0, note="no STDONE interrupt from the start-up run")
    t.setup()
    passed(t)
    t.counter("ROWS", 0, 0)
    t.counter("MAC_ACTIVE", 0, 0)
    t.rd("ERR_INFO", 0)

    # from the register, before any job
    start(t)
    passed(t)
    t.counter("ROWS", 0, 0)
    t.counter("MAC_ACTIVE", 0, 0)

    # a doorbell rung during a self-test waits for it, and the job is right
    t.memcfg(latency=40)
    ch = t.channels
    first = t.gemm_case(128, ch, 96, tile=64, tag=0x2610)
    t.submit(first["job"])
    t.wr("IRQ_ENABLE", t.irq_enable | tm.IRQ_STDONE)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    t.irq_status |= tm.IRQ_STDONE
    t.doorbell()
    t.wait_irq()
    t.wr("IRQ_ENABLE", t.irq_enable)
    t.check_ring()
    passed(t)
    t.counter("ROWS", 128 * 3, 128 * 3)
    t.expect(*first["expect"])

    # CTRL.SELFTEST while a job runs is ignored
    second = t.gemm_case(256, 2 * ch, 128, tile=64, tag=0x2611)
    index, = t.submit(second["job"])
    t.wr("IRQ_ENABLE", t.irq_enable | tm.IRQ_STDONE)
    t.doorbell()
    t.wait_event("desc", 1, timeout=20000)
    t.wait(200)
    t.rd("STATUS", tm.ST_BUSY, tm.ST_BUSY)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="ignored self-test")
    t.wait_irq()
    t.wr("IRQ_ENABLE", t.irq_enable)
    t.check_ring()
    passed(t)
    t.expect(*second["expect"])

    # and once more after the jobs
    start(t)
    passed(t)
    t.finish()
