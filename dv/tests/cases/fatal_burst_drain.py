# A write beat counter upset mid-burst: the engine goes fatal, the burst is
# finished with empty strobes, and a reset of the engine alone recovers it
import tad_model as tm

SEED = 2402

# Bit of the published write beat counter that is upset
WBEAT_BIT = 4


def build(t):
    t.setup()
    t.memcfg(latency=40, bp_aw=16, bp_b=16, seed=9)
    ch = t.channels

    # INT8 output of one group: 64-pixel tiles leave as four 32-beat bursts
    case = t.gemm_case(256, ch, 64, a_where="spm", b_where="spm", tile=64, tag=0x2500)
    t.run_jobs(*case["pre"])
    index, = t.submit(case["job"])
    t.doorbell(outcomes={index: tm.CAUSE["LOCKSTEP"]})
    t.act("ZEROSTRB", 1, note="drain may send empty strobes")
    t.wait_event("wbeat", 3, 32, timeout=40000, note="beat 4 of a 32-beat write")
    t.fault("dma_wbeat", WBEAT_BIT)

    # fatal, with every accepted burst completed
    t.act("WAITIRQ", 20000)
    drained = tm.ST_FATAL | tm.ST_DRAINED
    t.act("POLL", tm.CSR["STATUS"], drained, drained, 20000,
          note="fatal and drained")
    t.act("MEMIDLE")
    t.act("ZEROSTRB", 0, 1, 31, note="beats sent with empty strobes")
    t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED | tm.ST_BUSY)
    t.rd_set("LAST_CAUSE", [tm.CAUSE["LOCKSTEP"], tm.CAUSE["WATCHDOG"]], 0x1F)
    t.rd("LAST_JOB", t.last_job)
    t.rd("ALARM", tm.ALM_UE, tm.ALM_UE)
    t.act("RDNZ", tm.CSR["ALARM"], tm.ALM_LOCKSTEP | tm.ALM_WATCHDOG, note="mechanism")
    t.act("ALARMS", 0, 1)
    t.rd("IRQ_STATUS", tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_FATAL,
         tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_FATAL)

    # no job starts in the fatal state
    spare = t.gemm_case(64, ch, 64, a_where="spm", b_where="spm", tile=64, tag=0x2501)
    t.submit(spare["job"])
    t.act("DOORBELL", t.tail)
    t.wait(3000)
    t.rd("RING_HEAD", t.head)
    t.rd("LAST_JOB", t.last_job)
    t.act("MEMIDLE")

    # reset of the engine alone; the memory model keeps its queues and data
    t.reset(engine_only=True)
    t.setup()
    t.memcfg(latency=40, bp_aw=16, bp_w=16, bp_b=16, seed=10)
    again = t.gemm_case(256, ch, 64, tile=64, tag=0x2502)
    t.run_jobs(again["job"])
    t.check_alarms()
    t.expect(*again["expect"])
    t.finish()
