# A DMA write beat waiting in the DMA's W output register when a lockstep
# mismatch in an abort drain makes the engine fatal: once the bus has drained
# STATUS.IDLE rises, so an SoC may gate the clock
import tad_model as tm

SEED = 4402

COPY_BYTES = 16384

# The upset of the issue row index is a mismatch during the abort, as in
# selftest_fatal_lockstep. Each round puts the fatal entry on another cycle
# of the W stream of the aborted COPY.
SITE = "opf_issue_idx"
DELAYS = range(8)


def build(t):
    src = t.alloc(COPY_BYTES)
    t.poke(src, t.garbage(COPY_BYTES))
    dst = t.alloc(COPY_BYTES)
    spm = t.spm_alloc(COPY_BYTES)
    t.act("ZEROSTRB", 1, note="the drain sends the missing beats with empty strobes")
    for number, delay in enumerate(DELAYS):
        if number:
            t.reset(engine_only=True)
        t.setup()
        t.memcfg(latency=40, seed=number + 1)
        t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
        t.act("NOTE", number, note="round %d, upset %d cycles into the abort" % (number, delay))
        t.run_jobs(t.copy((src, 0), (spm, 1), COPY_BYTES, tag=0x4420 + number))

        index, = t.submit(t.copy((spm, 1), (dst, 0), COPY_BYTES, tag=0x4430 + number))
        t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
        t.wait_event("wbeat", 3, 32, timeout=20000, note="beat 4 of a 32-beat write")
        t.fault(SITE, 0, trigger="aborting", delay=delay)
        t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
        drained = tm.ST_FATAL | tm.ST_DRAINED
        t.act("POLL", tm.CSR["STATUS"], drained, drained, 20000, note="fatal and drained")

        # nothing is left on the bus, and once the rows of the job have left
        # the datapath as well (a few cycles more here) the engine is idle
        idle = tm.ST_IDLE | tm.ST_FATAL | tm.ST_DRAINED
        t.act("POLL", tm.CSR["STATUS"], idle | tm.ST_BUSY | tm.ST_ABORTING, idle, 100,
              note="idle once drained")
        t.alarm |= tm.ALM_UE | tm.ALM_LOCKSTEP
        t.irq_status |= tm.IRQ_ALARM_UE | tm.IRQ_FATAL
        t.fatal = True
        t.err_info = tm.CAUSE["LOCKSTEP"] | tm.ERRI_VALID | tm.ERRI_OVERFLOW | index << 16
        t.err = ("safety", None, None)
        t.wait_irq()
        t.check_ring()
        t.check_alarms()
        t.fault_off(SITE)
        t.act("MEMIDLE")
        t.rd("STATUS", idle, idle, note="still idle")
    t.act("ZEROSTRB", 0, 0, 0xFFFFFFFF)
    t.finish()
