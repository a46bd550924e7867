# Scrub rate at INTERVAL 1 and 6, one whole sweep, SWEEPS and SCRUB_READS
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from scrub_common import START_SLACK, rate, start_bounds  # noqa: E402

SEED = 3101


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
    low, high = start_bounds(40, period)
    t.rd_at(40, "SCRUB_ROW", low=low, high=high, note="first rows")
    t.rd_at(48, "SCRUB_SWEEPS", 0)

    # from four start cycles, one in each phase of the period, the scrub is
    # at the same row exactly one sweep time later and SWEEPS has risen by one
    sweep = t.scrub_sweep_cycles()
    starts = [120 + phase * (2 * period + 1) for phase in range(period)]
    for slot, at in enumerate(starts):
        t.rd_at(at, "SCRUB_ROW", keep=slot, note="phase %d" % slot)
    t.rd_at(starts[-1] + 8, "SCRUB_SWEEPS", 0, keep=4)

    # NEXT stays below the row count through the wrap, two rows per read
    wrap = sweep - 12 * 2 * period
    t.rd_at(wrap, "SCRUB_ROW", low=rows - 24 - START_SLACK // period, high=rows - 1, keep=5,
            note="rows before the wrap")
    for step in range(1, 25):
        t.rd_at(wrap + 2 * period * step, "SCRUB_ROW", since=5, low=2, modulo=rows, keep=5)
    t.rd_at(wrap + 2 * period * 24 + 8, "SCRUB_SWEEPS", 1, note="first sweep ended")

    for slot, at in enumerate(starts):
        t.rd_at(at + sweep, "SCRUB_ROW", since=slot, low=0, modulo=rows,
                note="same row one sweep later, phase %d" % slot)
    t.rd_at(starts[-1] + 8 + sweep, "SCRUB_SWEEPS", since=4, low=1, note="one sweep")
    t.scrub_sweep()

    # INTERVAL 1 and then 6, both from the next read
    rate(t, period, note=", INTERVAL 1")
    period = t.scrub(enable=1, interval=6)
    rate(t, period, first=40, note=", INTERVAL 6")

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
