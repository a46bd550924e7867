# The fatal drain reached at many beats of a write burst, with AW held back and W stalling
import tad_model as tm

SEED = 2404

# Bit of the published write beat counter that is upset
WBEAT_BIT = 4

# Beat of a 32-beat burst at which the counter is upset, one engine run each
BEATS = [0, 1, 2, 5, 9, 14, 20, 27, 30, 31]


# AW stalls often, so the beats of a burst go out while its address still
# waits on the bus and the tracker must count them ahead of the handshake.
# The memory model checks that every accepted burst ends with wlast on
# exactly its last beat, and MEMIDLE that none is left open.
def build(t):
    ch = t.channels
    for number, beat in enumerate(BEATS):
        if number:
            t.reset(engine_only=True)
        t.setup()
        t.spm_next = 0
        t.memcfg(latency=40, bp_aw=160, bp_w=96, bp_b=16, seed=21 + number)
        case = t.gemm_case(256, ch, 64, a_where="spm", b_where="spm", tile=64,
                           tag=0x2610 + number)
        t.run_jobs(*case["pre"])
        index, = t.submit(case["job"])
        t.doorbell(outcomes={index: tm.CAUSE["LOCKSTEP"]})
        t.act("ZEROSTRB", 1, note="drain may send empty strobes")
        t.wait_event("wbeat", beat, 32, timeout=40000, note="beat %d of a 32-beat write" % beat)
        t.fault("dma_wbeat", WBEAT_BIT)

        # fatal, with every accepted burst completed
        t.act("WAITIRQ", 40000)
        drained = tm.ST_FATAL | tm.ST_DRAINED
        t.act("POLL", tm.CSR["STATUS"], drained, drained, 40000, note="fatal and drained")
        t.act("MEMIDLE")
        t.act("ZEROSTRB", 0, 0, 32 * 8, note="beats sent with empty strobes")
        t.rd("STATUS", tm.ST_HALTED, tm.ST_HALTED | tm.ST_BUSY)
        t.rd_set("LAST_CAUSE", [tm.CAUSE["LOCKSTEP"], tm.CAUSE["WATCHDOG"]], 0x1F)
        t.rd("LAST_JOB", t.last_job)
        t.rd("ALARM", tm.ALM_UE, tm.ALM_UE)

    # reset of the engine alone, then a job runs in full
    t.reset(engine_only=True)
    t.setup()
    t.memcfg(latency=40, bp_aw=160, bp_w=96, bp_b=16, seed=40)
    again = t.gemm_case(64, ch, 64, tile=64, tag=0x261F)
    t.run_jobs(again["job"])
    t.check_alarms()
    t.expect(*again["expect"])
    t.finish()
