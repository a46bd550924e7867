# A self-test in the fatal state left by the watchdog, with the aborted job's
# bursts held by the memory and released before, during or after it
import tad_model as tm

LENGTH = 16384

# DMA_RD_BYTES is not defined in the fatal state, so it is left out
KEPT = [name for name in tm.COUNTERS if name != "DMA_RD_BYTES"]


def fatal_by_watchdog(t, job, hold):
    """Runs job with the channels in hold held, aborts it and waits for the
    watchdog to make the engine fatal."""
    t.mem_hold(**hold, note="hold the job's bursts")
    index, = t.submit(job)
    t.doorbell(outcomes={index: tm.CAUSE["ABORT"]})
    t.wait(1500)
    t.act("MEMBUSY", 2 if hold.get("w") else 1, note="bursts held")
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_ABORT, note="abort")
    t.act("POLL", tm.CSR["STATUS"], tm.ST_FATAL, tm.ST_FATAL, 6000, note="fatal")
    t.watchdog_expiry(index)
    t.wait_irq(timeout=1000)
    t.check_ring()
    t.check_alarms()


def selftest(t, release, write):
    """release is "before", "after" or the cycles from the CTRL.SELFTEST
    response to the release. The self-test passes and leaves ALARM, the
    counters and the bus as they were."""
    drained = tm.ST_FATAL | tm.ST_DRAINED
    if release == "before":
        t.mem_hold(note="release")
        t.act("POLL", tm.CSR["STATUS"], drained, drained, 4000, note="drained before")
    for name in KEPT:
        t.act("CNTKEEP", tm.COUNTERS.index(name))
    t.axi_keep("ar_data", "ar_desc", "aw", "w")

    t.wr("IRQ_ENABLE", tm.IRQ_STDONE)
    t.wr("CTRL", tm.CTRL_ENABLE | tm.CTRL_SELFTEST, note="self-test")
    if isinstance(release, int):
        t.wait(release)
        t.mem_hold(note="release during the self-test")
    t.act("STWAIT", 3, tm.ST_STDONE, tm.ST_STDONE, 5000, note="self-test in the fatal state")
    t.rd("IRQ_STATUS", tm.IRQ_STDONE)
    t.wr("IRQ_STATUS", tm.IRQ_STDONE, note="clear IRQ_STATUS")
    t.wr("IRQ_ENABLE", t.irq_enable)

    done = tm.ST_STDONE | tm.ST_STPASS | tm.ST_FATAL | tm.ST_HALTED
    t.rd("STATUS", done, done, note="passed, still fatal")
    t.rd("SELFTEST_FIRED", tm.FIRED_REACHED)
    t.rd("ALARM", t.alarm, note="ALARM as before")
    t.check_alarms()
    # The memory held W from the job's first beat, so one W beat of the DMA
    # was on the bus when the engine turned fatal. It counts in DMA_WR_BYTES
    # when a release inside the self-test lets the memory take it.
    for name in KEPT:
        held_beat = 16 if (write and isinstance(release, int) and name == "DMA_WR_BYTES") else 0
        t.act("CNTREL", tm.COUNTERS.index(name), held_beat, held_beat,
              note=name + (" up by the held DMA beat" if held_beat else " unchanged"))
    t.axi_count("ar_data", 0)
    t.axi_count("ar_desc", 0)
    t.axi_count("aw", 0)
    # the write drain's own beats may fall in the self-test
    if release == "before" or not write:
        t.axi_count("w", 0)

    if release == "after":
        t.mem_hold(note="release after")
    t.act("POLL", tm.CSR["STATUS"], drained, drained, 4000, note="drained")
    t.act("MEMIDLE")


def run(t, releases, write):
    for number, release in enumerate(releases):
        if number:
            t.reset(engine_only=True)
        t.setup()
        t.memcfg(latency=100, seed=number + 1)
        # the reset zero-fills the scratchpad, so every round takes the same regions
        if not number:
            src = t.alloc(LENGTH)
            t.poke(src, t.garbage(LENGTH))
            spm = t.spm_alloc(LENGTH)
            dst = t.alloc(LENGTH)
        t.act("NOTE", number, note="round %d, release %s" % (number, release))
        load = t.copy((src, 0), (spm, 1), LENGTH, tag=0x4300 + number)
        if write:
            t.run_jobs(load)
            t.act("ZEROSTRB", 1, note="the drain may send empty strobes")
            fatal_by_watchdog(t, t.copy((spm, 1), (dst, 0), LENGTH, tag=0x4380 + number),
                              {"w": True, "b": True})
        else:
            fatal_by_watchdog(t, load, {"r_ids": 1})
        selftest(t, release, write)
        if write:
            t.act("ZEROSTRB", 0, 0, LENGTH // 16, note="empty strobes of the drain")
    t.finish()
