# Abort during a descriptor fetch whose beats come long after the watchdog:
# the watchdog counts the wait, the engine goes fatal and the job ends
import tad_model as tm

SEED = 2610

# Read latency of the memory model, well past the 4,096-cycle watchdog
SLOW_READ = 6000


def build(t):
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    ch = t.channels
    case = t.gemm_case(8, ch, 32, tile=8, tag=0x2610)
    t.memcfg(latency=SLOW_READ, seed=3)
    index, = t.submit(case["job"])
    t.act("DOORBELL", t.tail)
    t.act("WAITARID", 1, 4000)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")

    # still waiting for the last beat, with the watchdog short of its limit
    t.wait(3900)
    busy = tm.ST_BUSY | tm.ST_HALTED | tm.ST_FATAL | tm.ST_ABORTING
    t.rd("STATUS", tm.ST_BUSY, busy, note="fetch still owed")

    # the watchdog, not the beats, ends the job
    t.act("POLL", tm.CSR["STATUS"], tm.ST_HALTED, tm.ST_HALTED, 400, note="ended by the watchdog")
    t.rd("STATUS", tm.ST_HALTED | tm.ST_FATAL, busy)
    t.rd("RING_HEAD", index)
    t.rd("LAST_JOB", index, note="tag 0, the descriptor never arrived")
    t.rd("LAST_CAUSE", tm.CAUSE["ABORT"], 0x1F)
    t.rd("ALARM", tm.ALM_UE | tm.ALM_WATCHDOG, 0x7F03)
    t.act("ALARMS", 0, 1)
    t.rd("ERR_INFO", tm.CAUSE["WATCHDOG"] | tm.ERRI_VALID, 0x11F)
    irqs = tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_FATAL
    t.rd("IRQ_STATUS", irqs, irqs)

    # the late beats are taken by the fatal drain
    drained = tm.ST_FATAL | tm.ST_DRAINED
    t.act("POLL", tm.CSR["STATUS"], drained, drained, 4000, note="fatal and drained")
    t.act("MEMIDLE")

    # a reset of the engine alone, and the same job runs in full
    t.reset(engine_only=True)
    t.setup()
    t.memcfg(latency=60, seed=4)
    again = t.gemm_case(8, ch, 32, tile=8, tag=0x2611)
    t.run_jobs(again["job"])
    t.check_alarms()
    t.expect(*again["expect"])
    t.finish()
