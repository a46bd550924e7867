# A self-test in the fatal state, after a watchdog expiry during an abort
# drain whose bursts the memory holds, with the bursts released before,
# during and after the self-test
import tad_model as tm

# 16 KiB, 32 bursts of 32 beats, so the DMA has every burst it may issue out
COPY_BYTES = 16384

# Release points in cycles after the CTRL.SELFTEST write. The held bursts take
# about 250 (write) or 500 (read) cycles to stream, so 730 and 930 put the
# drain over the DMA step of both builds. None releases after the self-test.
RELEASES = (-1, 730, 930, None)

FATAL_ALARM = tm.ALM_UE | tm.ALM_WATCHDOG

# Read latency, long enough for the hold to be set before the first data beat
LATENCY = 200


def fatal_job(t, side, hold):
    """A COPY whose bursts the memory holds, aborted and ended by the watchdog."""
    t.memcfg(latency=LATENCY, seed=5)
    dram = t.alloc(COPY_BYTES)
    spm = t.spm_alloc(COPY_BYTES)
    if side == "read":
        t.poke(dram, t.garbage(COPY_BYTES))
        job = t.copy((dram, 0), (spm, 1), COPY_BYTES, tag=0x3A00)
    else:
        job = t.copy((spm, 1), (dram, 0), COPY_BYTES, tag=0x3B00)
    index, = t.submit(job)
    t.act("DOORBELL", t.tail)

    # the descriptor comes in, and the bursts of the job are held
    t.wait_event("desc", 1, timeout=4000)
    t.memcfg(latency=LATENCY, seed=5, **hold)
    t.wait(400)
    t.rd("STATUS", tm.ST_BUSY, tm.ST_BUSY, note="job running against the held bus")
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    t.act("POLL", tm.CSR["STATUS"], tm.ST_FATAL, tm.ST_FATAL, 6000, note="watchdog, fatal")
    t.rd("STATUS", tm.ST_HALTED | tm.ST_FATAL, tm.ST_HALTED | tm.ST_FATAL | tm.ST_BUSY | tm.ST_DRAINED,
         note="fatal with the bursts still held")
    t.rd("LAST_JOB", index | job.tag << 16)
    t.rd("LAST_CAUSE", tm.CAUSE["ABORT"], 0x1F)
    t.rd("ALARM", FATAL_ALARM)
    irqs = tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_FATAL
    t.rd("IRQ_STATUS", irqs)
    t.wr("IRQ_STATUS", irqs, note="clear IRQ_STATUS")
    t.wr("IRQ_ENABLE", tm.IRQ_STDONE)


def release(t):
    t.memcfg(latency=40, seed=6)


def self_test(t, release_at):
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    if release_at is not None and release_at >= 0:
        t.wait(release_at)
        release(t)
    t.act("STWAIT", 3, tm.ST_STDONE, tm.ST_STDONE, 3000, note="self-test in the fatal state")


def passed(t):
    t.rd("IRQ_STATUS", tm.IRQ_STDONE)
    t.wr("IRQ_STATUS", tm.IRQ_STDONE, note="clear IRQ_STATUS")
    t.rd("STATUS", tm.ST_STDONE | tm.ST_STPASS | tm.ST_HALTED | tm.ST_FATAL,
         tm.ST_STDONE | tm.ST_STPASS | tm.ST_HALTED | tm.ST_FATAL | tm.ST_BUSY)
    t.rd("SELFTEST_FIRED", tm.FIRED_REACHED)
    t.rd("ALARM", FATAL_ALARM, note="no alarm from the self-test")
    t.act("ALARMS", 0, 1)
    for name in ("ECC_UE", "RESIDUE", "TRANSPORT", "LOCKSTEP"):
        t.counter(name, 0, 0)


def run(t, side):
    if side == "read":
        hold = {"hold_r": True}
    else:
        hold = {"hold_w": True, "hold_b": True}
        t.act("ZEROSTRB", 1, note="the drain sends the missing beats with empty strobes")
    for number, release_at in enumerate(RELEASES):
        t.setup()
        t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
        fatal_job(t, side, hold)
        if release_at is not None and release_at < 0:
            release(t)
            drained = tm.ST_FATAL | tm.ST_DRAINED
            t.act("POLL", tm.CSR["STATUS"], drained, drained, 4000, note="drained before the self-test")
        self_test(t, release_at)
        passed(t)
        if release_at is None:
            release(t)
        drained = tm.ST_FATAL | tm.ST_DRAINED
        t.act("POLL", tm.CSR["STATUS"], drained, drained, 4000, note="fatal and drained")
        t.act("MEMIDLE")

        # a second self-test on the quiet bus passes too
        self_test(t, None)
        passed(t)
        t.reset(engine_only=True)
        t.irq_enable = tm.IRQ_DONE | tm.IRQ_ERROR | tm.IRQ_ALARM_UE | tm.IRQ_FATAL

    # the engine runs a job in full after the last reset
    t.setup()
    t.memcfg(latency=40, seed=7)
    dram = t.alloc(COPY_BYTES)
    t.poke(dram, t.garbage(COPY_BYTES))
    out = t.alloc(COPY_BYTES)
    spm = t.spm_alloc(COPY_BYTES)
    t.run_jobs(t.copy((dram, 0), (spm, 1), COPY_BYTES, tag=0x3C00),
               t.copy((spm, 1), (out, 0), COPY_BYTES, tag=0x3C01))
    t.check_alarms()
    t.expect(out, COPY_BYTES)
    t.finish()
