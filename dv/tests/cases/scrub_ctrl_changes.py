# Scrub stopped, restarted and retimed mid-sweep, counters cleared, reset mid-sweep
import os
import sys

import tad_model as tm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from scrub_common import rate, start_bounds  # noqa: E402

SEED = 3102


def build(t):
    t.setup()
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    rows = t.scrub_rows

    period = t.scrub(enable=1, interval=1)
    t.wait(300)
    rate(t, period, note=", INTERVAL 1")

    # ENABLE cleared: the read in flight may still land, then NEXT holds
    t.mark()
    t.rd_at(10, "SCRUB_ROW", keep=0, note="before the stop")
    t.scrub(enable=0, interval=1)
    t.mark()
    t.rd_at(12, "SCRUB_ROW", since=0, low=0, high=24 // period + 2, modulo=rows, keep=0,
            note="rows read around the stop")
    t.rd_at(500, "SCRUB_ROW", since=0, low=0, modulo=rows, keep=0, note="held while stopped")
    t.rd_at(None, t.counter_addr("SCRUB_READS"), keep=1)
    t.wait(300)
    t.rd_at(None, "SCRUB_ROW", since=0, low=0, modulo=rows, keep=0, note="still held")
    t.rd_at(None, t.counter_addr("SCRUB_READS"), since=1, low=0, note="no reads while stopped")

    # ENABLE set again: resumes at NEXT at the same rate
    period = t.scrub(enable=1, interval=1)
    t.mark()
    low, high = start_bounds(40, period)
    t.rd_at(40, "SCRUB_ROW", since=0, low=low, high=high, modulo=rows, keep=0,
            note="resumed at NEXT")
    rate(t, period, note=", resumed")

    # INTERVAL changed while running; the first read under a new value may
    # still follow the old spacing, so each check starts later than that
    for interval in (6, 5, 0, 2, 3, 37, 1):
        old = period
        period = t.scrub(enable=1, interval=interval)
        rate(t, period, first=old + 30, note=", INTERVAL %d" % interval)

    # CNTCLR clears the scrub counters, with the scrub stopped so they hold
    t.scrub(enable=0, interval=1)
    t.wait(40)
    t.counter("SCRUB_CE", 0, 0)
    t.counter("SCRUB_UE", 0, 0)
    t.act("CNT", tm.COUNTERS.index("SCRUB_READS"), 200, tm.NO_LIMIT, note="SCRUB_READS before CNTCLR")
    t.clear_counters()
    for name in ("SCRUB_CE", "SCRUB_UE"):
        t.counter(name, 0, 0)
    t.rd_at(None, t.counter_addr("SCRUB_READS"), 0, keep=3, note="SCRUB_READS cleared")
    t.rd("SCRUB_SWEEPS", 0, note="SWEEPS, no sweep yet")

    # and then counts exactly the rows read after it
    t.rd_at(None, "SCRUB_ROW", keep=2)
    period = t.scrub(enable=1, interval=1)
    t.wait(600)
    t.scrub(enable=0, interval=1)
    t.wait(40)
    t.rd_at(None, "SCRUB_ROW", since=2, low=600 // period - 8, high=(600 + 40) // period + 2,
            modulo=rows, keep_rise=True, note="rows read in the run")
    t.rd_at(None, t.counter_addr("SCRUB_READS"), since=3, offset_from=2, low=0, high=0,
            note="SCRUB_READS equals the rows read")

    # reset mid-sweep: a CSR read in the first cycle after it, the scrub
    # registers at zero, and the scrub off until software enables it
    period = t.scrub(enable=1, interval=1)
    t.wait(400)
    t.rd_at(None, "SCRUB_ROW", low=400 // period - 8, high=rows - 1, note="mid-sweep")
    t.reset(cycles=4, first_read="SCRUB_ROW", first_expect=0)
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.wait(400)
    t.rd("SCRUB_CTRL", 0)
    t.rd("SCRUB_ROW", 0, note="no reads after reset")
    t.counter("SCRUB_READS", 0, 0)

    period = t.scrub(enable=1, interval=1)
    t.mark()
    low, high = start_bounds(40, period)
    t.rd_at(40, "SCRUB_ROW", low=low, high=high, keep=0, note="from row 0")
    t.rd_at(40 + 30 * period, "SCRUB_ROW", since=0, low=30, modulo=rows)

    # enabled from the start of the zero-fill, the scrub waits for it and
    # for the start-up self-test, but for the one cycle between the two
    t.reset(cycles=4, first_read="SCRUB_CTRL", first_expect=0)
    t.scrub(enable=1, interval=1, note="scrub on in the zero-fill")
    t.rd("STATUS", tm.ST_IDLE, note="zero-fill running")
    t.rd("SCRUB_ROW", 0, note="no reads in the zero-fill")
    t.act("POLL", tm.CSR["STATUS"], tm.ST_FILLED, tm.ST_FILLED, 20000, note="zero-fill")
    t.rd("STATUS", tm.ST_FILLED, tm.ST_FILLED | tm.ST_STDONE, note="start-up self-test running")
    t.rd_at(None, "SCRUB_ROW", low=0, high=1, keep=0, note="at most the read before the self-test")
    t.wait(300)
    t.rd("STATUS", tm.ST_FILLED, tm.ST_FILLED | tm.ST_STDONE, note="start-up self-test running")
    t.rd_at(None, "SCRUB_ROW", since=0, low=0, modulo=rows, keep=0, note="no reads in the self-test")
    t.act("POLL", tm.CSR["STATUS"], tm.ST_STDONE, tm.ST_STDONE, 20000, note="start-up self-test")
    t.mark()
    low, high = start_bounds(40, period)
    t.rd_at(40, "SCRUB_ROW", since=0, low=low, high=high + 2, modulo=rows, keep=0,
            note="on from NEXT after the self-test")
    t.rd_at(40 + 30 * period, "SCRUB_ROW", since=0, low=30, modulo=rows)
    t.check_alarms()
    t.finish()
