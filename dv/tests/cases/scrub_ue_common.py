# Waits and checks shared by the scrub error tests
import tad_model as tm


def sweep_timeout(t):
    # a sweep at INTERVAL 1 with room for the jobs that run through it
    return 3 * t.scrub_sweep_cycles(1) + 20000


def wait_sweeps(t, count):
    t.act("POLL", tm.CSR["SCRUB_SWEEPS"], 0xFFFFFFFF, count, sweep_timeout(t),
          note="sweep %d ended" % count)


def wait_reports(t, count):
    t.wait_event("counter", count, tm.COUNTERS.index("SCRUB_UE"), timeout=sweep_timeout(t),
                 note="%d scrub reports" % count)


def passed(t):
    """Expected state once the scrub has passed every flipped word, within
    the sweep under way, so SWEEPS is left as it was."""
    sweeps = t.scrub_sweeps
    t.scrub_sweep()
    t.scrub_sweeps = sweeps


def stop(t):
    # the read in flight and its write-back finish after ENABLE falls
    t.scrub(enable=0, interval=1)
    t.wait(64)


def check_reads(t, slot=7):
    """SCRUB_READS equals the rows of the completed sweeps plus NEXT, for a
    scrub that started at row 0 after the counters were cleared and that
    is stopped now."""
    t.rd_at(None, "SCRUB_ROW", keep=slot)
    t.rd_at(None, t.counter_addr("SCRUB_READS"), since=slot, low=t.scrub_rows * t.scrub_sweeps,
            note="SCRUB_READS against SWEEPS and NEXT")


def check_report(t):
    """SCRUB_UE, the scrub counters, ALARM, the alarm outputs and IRQ_STATUS
    after a report, and then ALARM and IRQ_STATUS cleared as a driver does.
    SWEEPS is not read, because the report can come in either of two sweeps."""
    t.rd("SCRUB_UE", t.scrub_ue_reg)
    t.counter("SCRUB_CE", t.scrub_ce_count, t.scrub_ce_count)
    t.counter("SCRUB_UE", t.scrub_ue_count, t.scrub_ue_count)
    t.check_alarms()
    t.rd("IRQ_STATUS", t.irq_status)
    if t.irq_status:
        t.wr("IRQ_STATUS", t.irq_status, note="clear IRQ_STATUS")
    t.irq_status = 0
    t.clear_alarms()
