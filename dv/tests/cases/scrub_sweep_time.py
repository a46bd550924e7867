# Scrub rate at INTERVAL 1 and 6, one whole sweep, SWEEPS and SCRUB_READS
import tad_model as tm

SEED = 3101

# The first read after ENABLE has no specified latency, so the row reached
# soon after it is only bounded. Every rate check after it is exact.
START_SLACK = 16


def start_bounds(t, cycles, period):
    return max(cycles - START_SLACK, 0) // period, (cycles + START_SLACK) // period + 1


def build(t):
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.clear_counters()
    t.check_scrub()
    t.rd("SCRUB_CTRL", 0)
    t.rd("SCRUB_ROW", 0)
    t.counter("SCRUB_READS", 0, 0)
    rows = t.scrub_rows

    # INTERVAL 1: one row every four cycles
    period = t.scrub(enable=1, interval=1)
    t.mark()
    low, high = start_bounds(t, 40, period)
    t.rd_at(40, "SCRUB_ROW", low=low, high=high, keep=0, note="first rows")
    at = 40
    for steps in (2, 3, 16, 250):
        at += steps * period
        t.rd_at(at, "SCRUB_ROW", since=0, low=steps, modulo=rows, keep=0,
                note="%d rows in %d cycles" % (steps, steps * period))

    # NEXT wraps to row 0 once a sweep time after the start, two rows per read
    sweep = t.scrub_sweep_cycles()
    last = at + 8
    t.rd_at(last, "SCRUB_SWEEPS", 0, keep=1)
    t.rd_at(last + 8, "SCRUB_ROW", keep=2)
    wrap = sweep - 12 * 2 * period
    t.rd_at(wrap, "SCRUB_ROW", low=rows - 24 - START_SLACK // period, high=rows - 1, keep=0,
            note="rows before the wrap")
    for step in range(1, 25):
        t.rd_at(wrap + 2 * period * step, "SCRUB_ROW", since=0, low=2, modulo=rows, keep=0)
    t.rd_at(wrap + 2 * period * 24 + 8, "SCRUB_SWEEPS", 1, note="first sweep ended")

    # and one sweep time after a read, the scrub is at the same row
    t.rd_at(last + sweep, "SCRUB_SWEEPS", since=1, low=1, keep=1, note="one sweep")
    t.rd_at(last + 8 + sweep, "SCRUB_ROW", since=2, low=0, modulo=rows, keep=2,
            note="same row one sweep later")
    t.scrub_sweep()

    # INTERVAL 6 from the next read
    period = t.scrub(enable=1, interval=6)
    t.mark()
    t.rd_at(30, "SCRUB_ROW", keep=0)
    at = 30
    for steps in (2, 5, 40):
        at += steps * period
        t.rd_at(at, "SCRUB_ROW", since=0, low=steps, modulo=rows, keep=0,
                note="%d rows in %d cycles" % (steps, steps * period))

    # stopped, SCRUB_READS holds every row read since reset
    t.scrub(enable=0, interval=6)
    t.wait(40)
    t.rd_at(None, "SCRUB_ROW", keep=3)
    t.rd_at(None, t.counter_addr("SCRUB_READS"), since=3, low=rows * t.scrub_sweeps,
            note="SCRUB_READS against the rows")
    t.rd(t.counter_addr("SCRUB_READS") + 4, 0, note="SCRUB_READS high word")
    t.rd_at(None, "SCRUB_SWEEPS", t.scrub_sweeps)

    # no alarm, no ECC count and nothing reported
    t.check_scrub()
    t.check_alarms()
    t.rd("IRQ_STATUS", 0)
    for name in ("ECC_CE", "ECC_UE"):
        t.counter(name, 0, 0)

    # CNTCLR clears the counters but not SWEEPS, which is a register
    t.clear_counters()
    for name in ("SCRUB_READS", "SCRUB_CE", "SCRUB_UE"):
        t.counter(name, 0, 0)
    t.rd("SCRUB_SWEEPS", t.scrub_sweeps)
    t.rd_at(None, "SCRUB_ROW", since=3, low=0, note="NEXT held while stopped")
    t.finish()
